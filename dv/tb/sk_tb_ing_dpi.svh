// Ingress reference model imports

`ifndef SK_TB_ING_DPI_SVH
`define SK_TB_ING_DPI_SVH

// Model life cycle
import "DPI-C" function void skm_ing_init();
import "DPI-C" function void skm_ing_reset();
import "DPI-C" function void skm_ing_set_udp_port(input int port);

// Context image and commands
import "DPI-C" function void skm_ing_ctx_sync(input int sa, input byte unsigned ctx[512]);
import "DPI-C" function void skm_ing_install(input int sa);
import "DPI-C" function void skm_ing_uninstall(input int sa);
import "DPI-C" function void skm_ing_fault(input int sa);
import "DPI-C" function void skm_ing_invalidate(input int sa);
import "DPI-C" function int skm_ing_flush_image(input int sa, output byte unsigned ctx[512]);
import "DPI-C" function int skm_ing_flush(input int sa);

// SA table
import "DPI-C" function int skm_ing_lkp_set(input int spi, input int lai);
import "DPI-C" function int skm_ing_lkp_insert(input int spi, input int lai, input int sa);
import "DPI-C" function int skm_ing_lkp_delete(input int spi, input int lai);
import "DPI-C" function int skm_ing_lkp_find(input int spi, input int lai);

// Prediction, rules in dv/model/sk_model_ing.h
import "DPI-C" function int skm_ing_packet(
  input  int                 lai,
  input  int                 ordinal,
  input  byte unsigned       pkt[10240],
  input  int                 len,
  input  int                 lookup,
  input  int                 racing,
  output byte unsigned       out[10240],
  output int                 out_len,
  output longint unsigned    rec,
  output longint unsigned    seq,
  output int                 info[10],
  output int                 nevt,
  output longint unsigned    evt[4]
);

// Window and host image
import "DPI-C" function longint unsigned skm_ing_top(input int sa);
import "DPI-C" function int skm_ing_window_bit(input int sa, input longint unsigned number);
import "DPI-C" function void skm_ing_ctx_image(input int sa, output byte unsigned ctx[512]);
import "DPI-C" function int skm_ing_ctx_compare(input int sa, input byte unsigned ctx[512]);

// Peer-side encapsulation and tag check
import "DPI-C" function int skm_ing_encap(
  input  byte unsigned       ctx[512],
  input  byte unsigned       inner[10240],
  input  int                 inner_len,
  input  longint unsigned    seq,
  input  byte unsigned       iv[16],
  input  byte unsigned       outer[40],
  input  int                 opts[8],
  output byte unsigned       out[10240]
);
import "DPI-C" function int skm_ing_icv_ok(
  input byte unsigned    ctx[512],
  input byte unsigned    pkt[10240],
  input int              len,
  input longint unsigned seq
);

`endif
