// AES function unit test

module tb_aes;

  logic         clk;
  logic         rst_n = 1'b0;
  logic         start = 1'b0;
  logic         key256 = 1'b0;
  logic [255:0] key = '0;
  logic [127:0] plaintext = '0;
  wire          done;
  wire  [127:0] ciphertext;
  wire  [127:0] recovered;

  int           passed = 0;
  int           failed = 0;

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  aes_iter u_aes (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .key256    (key256),
      .key       (key),
      .plaintext (plaintext),
      .done      (done),
      .ciphertext(ciphertext),
      .recovered (recovered)
  );

  task automatic check(input string what, input logic [127:0] got, input logic [127:0] expected);
    if (got === expected) begin
      passed++;
      $display("aes: %s ok", what);
    end else begin
      failed++;
      $display("FAIL aes %s got %h expected %h", what, got, expected);
    end
  endtask

  task automatic run(input bit use_256, input logic [255:0] key_value,
                     input logic [127:0] expected);
    @(negedge clk);
    key256 = use_256;
    key = key_value;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    wait (done);
    @(negedge clk);
    check(use_256 ? "AES-256 encrypt" : "AES-128 encrypt", ciphertext, expected);
    check(use_256 ? "AES-256 decrypt" : "AES-128 decrypt", recovered, plaintext);
  endtask

  initial begin
    plaintext = 128'h00112233445566778899aabbccddeeff;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Run the FIPS-197 appendix C.1 and C.3 vectors
    run(1'b0, {128'h000102030405060708090a0b0c0d0e0f, 128'd0},
        128'h69c4e0d86a7b0430d8cdb78070b4c55a);

    // Check the last round key against the appendix C.1 trace
    check("AES-128 round key 10", u_aes.round_keys[10], 128'h13111d7fe3944a17f307a78b4d2b30c5);

    run(1'b1, 256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f,
        128'h8ea2b7ca516745bfeafc49904b496089);

    // Check the last round key against the appendix C.3 trace
    check("AES-256 round key 14", u_aes.round_keys[14], 128'h24fc79ccbf0979e9371ac23c6d68de36);

    $display("aes: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "aes failed");
    $finish;
  end

endmodule
