// Testbench interfaces

interface sk_ctl_if (
    input logic clk
);
  logic rst_n;
  logic irq;
  int unsigned edges;

  // Count clock edges since rst_n rose, to know when the internal reset lets go
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges <= 0;
    else if (edges < 8) edges <= edges + 1;
  end
endinterface

interface sk_pkt_in_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic [ 31:0] tkeep;
  logic         tlast;
  logic [ 11:0] tuser;
endinterface

interface sk_pkt_out_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [255:0] tdata;
  logic [ 31:0] tkeep;
  logic         tlast;
  logic [ 31:0] tuser;
endinterface

interface sk_rec_if (
    input logic clk
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tlast;
endinterface

interface sk_axi_if (
    input logic clk
);
  logic [  3:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 63:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface

interface sk_axil_if (
    input logic clk
);
  logic [15:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
endinterface
