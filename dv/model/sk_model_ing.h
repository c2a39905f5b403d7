// Skive-IPsec ingress reference model

#ifndef SK_MODEL_ING_H
#define SK_MODEL_ING_H

// Byte arrays are in wire order. Types follow the prototypes that Verilator
// generates for dv/tb/sk_tb_ing_dpi.svh. The ingress model keeps its own
// state, apart from the egress model of sk_model.h, so one program can hold
// both.

#ifdef __cplusplus
extern "C" {
#endif

// Model life cycle
void skm_ing_init(void);
void skm_ing_reset(void);
void skm_ing_set_udp_port(int port);

// Context image and commands
//
// skm_ing_ctx_sync replaces the host image of sa. A cached copy is replaced
// only at the next fetch. Install an SA again only after an uninstall or
// with a freshly synced context: a cached line is dropped without a
// write-back, so the next fetch finds CHECKED_OUT set and faults the SA,
// while a line that had been evicted was written back and fetches cleanly.
// The model assumes the line was still cached.
void skm_ing_ctx_sync(int sa, const unsigned char* ctx);
void skm_ing_install(int sa);
void skm_ing_uninstall(int sa);

// Call when an invalidate has completed: the line is written back and the
// next packet fetches the host image again, which may hold new keys.
void skm_ing_invalidate(int sa);

// Flush. skm_ing_flush_image writes into ctx the image that a flush made now
// leaves in host memory and returns the command status: 0x00 done, 0x04 when
// the SA is faulted. A cached SA is written with SEQ, the counts, STATE with
// CHECKED_OUT set and the window, and stays cached. An SA that is not cached
// writes nothing, and ctx then holds the host image unchanged. LEASE is not
// specified for ingress. skm_ing_flush makes the same flush and keeps its
// image as the model's host image. Neither changes the cached state.
int skm_ing_flush_image(int sa, unsigned char* ctx);
int skm_ing_flush(int sa);

// Call when the testbench answers a fetch or write of sa with an error.
void skm_ing_fault(int sa);

// SA table commands, applied when their done event has been read. They
// return the command status: 0x00 done, 0x02 set full, 0x03 no entry,
// 0x05 key exists.
int skm_ing_lkp_set(int spi, int lai);
int skm_ing_lkp_insert(int spi, int lai, int sa);
int skm_ing_lkp_delete(int spi, int lai);
int skm_ing_lkp_find(int spi, int lai);

// Ingress prediction
//
// Call once per input packet, in input order within each SA. lookup is -1
// to search the model's SA table, -2 to treat the key as missing and an SA
// index to use that SA, for a packet that met an SA table command in flight.
//
// racing is the number of earlier packets of the packet's SA that the model
// committed and that were still without their disposition when this packet
// entered the block. The window check at dispatch sees only the commits that
// have happened by then, so the block may judge the packet against any of
// the last racing window states, with its number inferred from that state's
// top, and then check the commit against the current window. The reasons
// that these states give, other than the model's own, are returned as a
// mask in info[1]. They are always drops. The hard lifetime has the same
// race, because the model checks it against committed counts only, so a
// test must let the SA go idle before a packet that reaches a hard limit.
//
// Return value, the output status:
//   1  processed: out holds the expected packet, rec is 0
//   2  bypass:    out holds the input packet unchanged, rec is 0
//   3  exception: out holds the input packet unchanged, rec the record
//   0  drop:      out_len is 0, rec holds the drop record
//  -1  bad call
// seq is the inferred 64-bit number of an ESP packet that reached the
// window check, else 0. nevt events (soft expiry, hard expiry, SA fault)
// are written to evt.
//
// info[0]  SA index found, or -1
// info[1]  bit r set when the block may drop with reason r instead
// info[2]  1 when the packet committed and moved or marked the window
// info[3]  1 when the ICV verified, 0 when it failed, -1 when not checked
// info[4]  0 parser drop or exception, 1 bypass, 2 ESP
// info[5]  1 when the packet arrived UDP-encapsulated
// info[6]  the next header from the trailer, or -1
// info[7]  1 when the SA found is a CBC SA
// info[8]  bit r set when a drop with reason r is made before decryption
//          (SA checks, CBC length, window pre-check)
// info[9]  bit r set when a drop with reason r is made after decryption
//          (ICV, trailer checks, dummy, replay at the commit)
// Bits 8 and 9 cover the model's own reason and those of info[1]. A CBC
// SA keeps the order of its records only within each of the two groups.
int skm_ing_packet(int lai, int ordinal, const unsigned char* pkt, int len,
                   int lookup, int racing, unsigned char* out, int* out_len,
                   unsigned long long* rec, unsigned long long* seq, int* info,
                   int* nevt, unsigned long long* evt);

// Every packet predicted here is counted in the ingress counters (build 1 of
// skm_count_read in sk_model.h).

// Window top and one bit of the model's window, for directed checks
unsigned long long skm_ing_top(int sa);
int skm_ing_window_bit(int sa, unsigned long long number);

// Host image the model expects for sa once it has been uninstalled and every
// write of the block has landed. skm_ing_ctx_compare skips LEASE, which the
// ingress build does not use, and returns -1 on a match or the offset of the
// first wrong byte.
void skm_ing_ctx_image(int sa, unsigned char* ctx);
int skm_ing_ctx_compare(int sa, const unsigned char* ctx);

// Peer-side encapsulation, for stimulus
//
// ctx is the SA's context image, GCM or CBC by its flags. In tunnel mode
// inner is the inner packet, or any bytes for a dummy, and outer holds the
// outer IP header image (20 or 40 bytes, the version from its first nibble).
// In transport mode inner is an IP packet whose header becomes the outer
// header, and outer is unused. The ESP packet is UDP-encapsulated when the
// context has UDP set. iv holds 8 bytes for GCM and 16 for CBC.
//
// opts[0]  next header, -1 for the usual one
// opts[1]  pad length, -1 for the smallest that aligns the text to 4 bytes
//          (GCM) or 16 bytes (CBC)
// opts[2]  index of a pad byte to corrupt, -1 for none
// opts[3]  UDP source port
// opts[4]  UDP destination port
// opts[5]  high sequence half put in the AAD or the CBC ICV, -1 for seq >> 32
// opts[6]  1 to flip one ICV bit
// opts[7]  pad length byte, -1 for the pad length
// Returns the packet length, or -1 when it would pass 10,240 bytes or a CBC
// text would not fill whole blocks.
int skm_ing_encap(const unsigned char* ctx, const unsigned char* inner,
                  int inner_len, unsigned long long seq, const unsigned char* iv,
                  const unsigned char* outer, const int* opts,
                  unsigned char* out);

// ICV check of an ESP packet with the given 64-bit number and the cipher of
// ctx, without the model's window or table. Returns 1 when the ICV verifies.
int skm_ing_icv_ok(const unsigned char* ctx, const unsigned char* pkt,
                   int len, unsigned long long seq);

#ifdef __cplusplus
}
#endif

#endif
