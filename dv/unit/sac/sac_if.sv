// SA cache testbench interface

interface sac_if (
    input logic clk
);

  logic          rst_n;

  // Descriptors
  logic          frm_dsc_valid;
  logic          sac_dsc_ready;
  logic [   7:0] frm_dsc_handle;
  logic [  13:0] frm_dsc_len;
  logic [  11:0] frm_dsc_sa;
  logic [  15:0] frm_dsc_ord;
  logic          frm_dsc_v6;
  logic [   6:0] frm_dsc_hlen;
  logic [   7:0] frm_dsc_proto;
  logic [   7:0] frm_dsc_tos;
  logic [   1:0] frm_dsc_kind;
  logic [   7:0] frm_dsc_rsn;
  logic [  31:0] frm_dsc_seq_lo;
  logic [  63:0] frm_dsc_iv;
  logic          frm_dsc_udp;
  logic [  13:0] frm_dsc_text_len;

  // Jobs
  logic          sac_job_valid;
  logic          sac_job_ready;
  logic [   1:0] job_kind;
  logic [   7:0] job_rsn;
  logic [   7:0] job_handle;
  logic [  13:0] job_len;
  logic [  13:0] job_text_len;
  logic [   7:0] job_pad_len;
  logic [   7:0] job_next_hdr;
  logic          job_v6;
  logic [   6:0] job_hlen;
  logic [   7:0] job_tos;
  logic [  11:0] job_sa;
  logic [  15:0] job_ord;
  logic          job_tunnel;
  logic          job_outer_v6;
  logic          job_udp;
  logic          job_esn;
  logic          job_dscp_set;
  logic [  31:0] job_spi;
  logic [  63:0] job_seq;
  logic [ 511:0] job_tpl;
  logic          job_key256;
  logic [1919:0] job_rk;
  logic [ 511:0] job_hk;
  logic          job_cbc;
  logic [  31:0] job_salt;
  logic [  63:0] job_iv;
  logic [   7:0] job_line;
  logic [  15:0] job_nat_adj;
  logic          frm_rel_valid;
  logic          frm_disp_valid;
  logic          frm_disp_pool;
  logic [   7:0] frm_rel_line;

  // Commits, ingress only
  logic          frm_cm_valid;
  logic          seq_cm_ready;
  logic          frm_cm_commit;
  logic [   7:0] frm_cm_line;
  logic [  11:0] frm_cm_sa;
  logic [  63:0] frm_cm_seq;
  logic [  13:0] frm_cm_len;
  logic          seq_cv_valid;
  logic          seq_cv_ok;
  logic          seq_cv_fault;

  // AXI4 master
  logic [   3:0] m_axi_awid;
  logic [  63:0] m_axi_awaddr;
  logic [   7:0] m_axi_awlen;
  logic [   2:0] m_axi_awsize;
  logic [   1:0] m_axi_awburst;
  logic          m_axi_awvalid;
  logic          m_axi_awready;
  logic [ 255:0] m_axi_wdata;
  logic [  31:0] m_axi_wstrb;
  logic          m_axi_wlast;
  logic          m_axi_wvalid;
  logic          m_axi_wready;
  logic [   3:0] m_axi_bid;
  logic [   1:0] m_axi_bresp;
  logic          m_axi_bvalid;
  logic          m_axi_bready;
  logic [   3:0] m_axi_arid;
  logic [  63:0] m_axi_araddr;
  logic [   7:0] m_axi_arlen;
  logic [   2:0] m_axi_arsize;
  logic [   1:0] m_axi_arburst;
  logic          m_axi_arvalid;
  logic          m_axi_arready;
  logic [   3:0] m_axi_rid;
  logic [ 255:0] m_axi_rdata;
  logic [   1:0] m_axi_rresp;
  logic          m_axi_rlast;
  logic          m_axi_rvalid;
  logic          m_axi_rready;

  // Commands and events
  logic [  63:0] evt_ctx_base;
  logic          evt_cmd_valid;
  logic          sac_cmd_ready;
  logic [   3:0] evt_cmd_op;
  logic [  11:0] evt_cmd_sa;
  logic [   7:0] evt_cmd_tag;
  logic          sac_cmd_done;
  logic [   7:0] sac_cmd_done_tag;
  logic [   7:0] sac_cmd_done_status;
  logic [   3:0] sac_cmd_done_op;
  logic [  11:0] sac_cmd_done_sa;
  logic          sac_evt_valid;
  logic [  63:0] sac_evt_data;
  logic [   2:0] sac_evt_lost;
  logic          seq_evt_valid;
  logic [  63:0] seq_evt_data;
  logic [   1:0] sac_ecc_corr;
  logic [   1:0] sac_ecc_uncorr;


  // Register port of the event queue
  logic [  15:0] s_axil_awaddr;
  logic          s_axil_awvalid;
  logic          s_axil_awready;
  logic [  31:0] s_axil_wdata;
  logic [   3:0] s_axil_wstrb;
  logic          s_axil_wvalid;
  logic          s_axil_wready;
  logic [   1:0] s_axil_bresp;
  logic          s_axil_bvalid;
  logic          s_axil_bready;
  logic [  15:0] s_axil_araddr;
  logic          s_axil_arvalid;
  logic          s_axil_arready;
  logic [  31:0] s_axil_rdata;
  logic [   1:0] s_axil_rresp;
  logic          s_axil_rvalid;
  logic          s_axil_rready;

endinterface
