+incdir+rtl/include
rtl/common/sk_aes_key_step.v
rtl/common/sk_aes_round.v
rtl/common/sk_aes_sbox.v
rtl/common/sk_bank_ram.v
rtl/common/sk_fifo.v
rtl/common/sk_gf128_mul.v
rtl/common/sk_ram_1r1w.v
rtl/common/sk_ram_sp.v
rtl/common/sk_rst_sync.v
rtl/common/sk_secded_dec.v
rtl/common/sk_secded_enc.v
rtl/common/sk_sha256_round.v
rtl/buf/sk_buf.v
rtl/buf/sk_buf_free.v
rtl/buf/sk_buf_rd.v
rtl/cbh/sk_cbh.v
rtl/cbh/sk_cbh_coll.v
rtl/cbh/sk_cbh_dist.v
rtl/cbh/sk_cbh_eng.v
rtl/cbh/sk_cbh_eng_aes.v
rtl/cbh/sk_cbh_eng_key.v
rtl/cbh/sk_cbh_eng_sha.v
rtl/cbh/sk_cbh_ring.v
rtl/evt/sk_evt.v
rtl/frm/sk_frm_back.v
rtl/frm/sk_frm_back_disp.v
rtl/frm/sk_frm_back_emit.v
rtl/frm/sk_frm_back_hdr.v
rtl/frm/sk_frm_back_merge.v
rtl/frm/sk_frm_front.v
rtl/frm/sk_frm_parse.v
rtl/gcm/sk_gcm.v
rtl/gcm/sk_gcm_aes.v
rtl/gcm/sk_gcm_ctr.v
rtl/gcm/sk_gcm_ghash.v
rtl/gcm/sk_gcm_rfifo.v
rtl/gcm/sk_gcm_xor.v
rtl/sac/sk_sac.v
rtl/sac/sk_sac_cmd.v
rtl/sac/sk_sac_ctl.v
rtl/sac/sk_sac_refetch.v
rtl/sac/sk_sac_lines.v
rtl/sac/sk_sac_lookup.v
rtl/sac/sk_sac_park.v
rtl/sac/sk_sac_plru.v
rtl/sac/sk_sac_dispatch.v
rtl/sac/sk_sac_fill.v
rtl/sac/sk_sac_hmac.v
rtl/sac/sk_sac_mem.v
rtl/seq/sk_seq.v
rtl/seq/sk_seq_ing.v
rtl/top/sk_egress_top.v
