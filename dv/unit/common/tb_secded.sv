// SECDED unit test

module tb_secded;

  localparam RANDOM_WORDS = 2000;
  localparam DOUBLE_SAMPLES = 50000;

  logic [63:0] data;
  wire  [71:0] code;
  logic [71:0] received;
  wire  [63:0] decoded;
  wire         corrected;
  wire         uncorrectable;

  int          passed = 0;
  int          failed = 0;

  sk_secded_enc u_enc (
      .data(data),
      .code(code)
  );

  sk_secded_dec u_dec (
      .code         (received),
      .data         (decoded),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  task automatic check(input string what, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL %s data=%h received=%h", what, data, received);
    end
  endtask

  function automatic logic [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  initial begin
    int first;
    int second;
    bit single_ok;

    // Pass clean words
    $display("secded: clean words");
    for (int word = 0; word < RANDOM_WORDS; word++) begin
      data = (word == 0) ? 64'd0 : (word == 1) ? {64{1'b1}} : random_word();
      #1 received = code;
      #1 check("clean", decoded == data && !corrected && !uncorrectable);
    end

    // Correct every single-bit error
    $display("secded: single-bit errors");
    for (int word = 0; word < 64; word++) begin
      data = random_word();
      #1;
      single_ok = 1'b1;
      for (int position = 0; position < 72; position++) begin
        received = code ^ (72'd1 << position);
        #1;
        if (!(decoded == data && corrected && !uncorrectable)) begin
          single_ok = 1'b0;
          $display("FAIL single bit %0d", position);
        end
      end
      check("single", single_ok);
    end

    // Flag random double-bit errors
    $display("secded: double-bit errors");
    for (int sample = 0; sample < DOUBLE_SAMPLES; sample ++) begin
      data  = random_word();
      first = $urandom_range(71, 0);
      do second = $urandom_range(71, 0); while (second == first);
      #1 received = code ^ (72'd1 << first) ^ (72'd1 << second);
      #1 check("double", uncorrectable && !corrected);
    end

    $display("secded: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "secded failed");
    $finish;
  end

endmodule
