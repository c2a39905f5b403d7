/* Skive-IPsec register map */

#ifndef SK_IPSEC_REGS_H
#define SK_IPSEC_REGS_H

/* Register offsets */
#define SK_IPSEC_REG_ID                0x0000u
#define SK_IPSEC_REG_CTRL              0x0004u
#define SK_IPSEC_REG_STATUS            0x0008u
#define SK_IPSEC_REG_CTX_BASE_LO       0x0010u
#define SK_IPSEC_REG_CTX_BASE_HI       0x0014u
#define SK_IPSEC_REG_UDP_PORT          0x0018u
#define SK_IPSEC_REG_IRQ_STATUS        0x0020u
#define SK_IPSEC_REG_IRQ_MASK          0x0024u
#define SK_IPSEC_REG_CMD_WORD          0x0030u
#define SK_IPSEC_REG_CMD_ARG           0x0034u
#define SK_IPSEC_REG_CMD_SPACE         0x0038u
#define SK_IPSEC_REG_EVT_LO            0x0040u
#define SK_IPSEC_REG_EVT_HI            0x0044u
#define SK_IPSEC_REG_EVT_POP           0x0048u
#define SK_IPSEC_REG_EVT_COUNT         0x004Cu
#define SK_IPSEC_REG_EVT_LOST          0x0050u
#define SK_IPSEC_REG_ECC_CORRECTED     0x0060u
#define SK_IPSEC_REG_ECC_UNCORRECTABLE 0x0064u
#define SK_IPSEC_REG_SA_DROP_INDEX     0x0070u
#define SK_IPSEC_REG_SA_DROP_COUNT     0x0074u

/* Traffic counters, 64 bits each: read LO first, which latches HI */
#define SK_IPSEC_REG_IN_PKTS_LO          0x0200u
#define SK_IPSEC_REG_IN_PKTS_HI          0x0204u
#define SK_IPSEC_REG_IN_BYTES_LO         0x0208u
#define SK_IPSEC_REG_IN_BYTES_HI         0x020Cu
#define SK_IPSEC_REG_PROCESSED_PKTS_LO   0x0210u
#define SK_IPSEC_REG_PROCESSED_PKTS_HI   0x0214u
#define SK_IPSEC_REG_PROCESSED_BYTES_LO  0x0218u
#define SK_IPSEC_REG_PROCESSED_BYTES_HI  0x021Cu
#define SK_IPSEC_REG_BYPASS_PKTS_LO      0x0220u
#define SK_IPSEC_REG_BYPASS_PKTS_HI      0x0224u
#define SK_IPSEC_REG_BYPASS_BYTES_LO     0x0228u
#define SK_IPSEC_REG_BYPASS_BYTES_HI     0x022Cu
#define SK_IPSEC_REG_EXCEPTION_PKTS_LO   0x0230u
#define SK_IPSEC_REG_EXCEPTION_PKTS_HI   0x0234u
#define SK_IPSEC_REG_EXCEPTION_BYTES_LO  0x0238u
#define SK_IPSEC_REG_EXCEPTION_BYTES_HI  0x023Cu
#define SK_IPSEC_REG_RECORDS_LO          0x0240u
#define SK_IPSEC_REG_RECORDS_HI          0x0244u

/* Records per reason code, 0x01 to 0x14 */
#define SK_IPSEC_REG_RSN_BASE          0x0300u
#define SK_IPSEC_REG_RSN(code)         (SK_IPSEC_REG_RSN_BASE + 4u * (unsigned)(code))
#define SK_IPSEC_RSN_FIRST             0x01u
#define SK_IPSEC_RSN_LAST              0x14u

/* ID values */
#define SK_IPSEC_ID_EGRESS      0x534B0100u
#define SK_IPSEC_ID_INGRESS     0x534B0101u
#define SK_IPSEC_ID_IS_INGRESS  (1u << 0)

/* CTRL */
#define SK_IPSEC_CTRL_ENABLE    (1u << 0)

/* STATUS, 0x4 after reset */
#define SK_IPSEC_STATUS_READY      (1u << 0)
#define SK_IPSEC_STATUS_CMD_FULL   (1u << 1)
#define SK_IPSEC_STATUS_EVT_EMPTY  (1u << 2)
#define SK_IPSEC_STATUS_RESET      0x4u

/* CTX_BASE_LO keeps bits 31:9 */
#define SK_IPSEC_CTX_BASE_ALIGN    512u
#define SK_IPSEC_CTX_STRIDE        512u

/* UDP_PORT */
#define SK_IPSEC_UDP_PORT_RESET    4500u
#define SK_IPSEC_UDP_PORT_MASK     0xFFFFu

/* IRQ_STATUS and IRQ_MASK */
#define SK_IPSEC_IRQ_EVENT         (1u << 0)
#define SK_IPSEC_IRQ_OVERFLOW      (1u << 1)

/* SA_DROP_INDEX */
#define SK_IPSEC_SA_DROP_INDEX_MASK 0xFFFu

/* CMD_WORD fields */
#define SK_IPSEC_CMD_OP_SHIFT      28
#define SK_IPSEC_CMD_OP_MASK       0xFu
#define SK_IPSEC_CMD_TAG_SHIFT     20
#define SK_IPSEC_CMD_TAG_MASK      0xFFu
#define SK_IPSEC_CMD_LAI_SHIFT     12
#define SK_IPSEC_CMD_LAI_MASK      0xFFu
#define SK_IPSEC_CMD_SA_SHIFT      0
#define SK_IPSEC_CMD_SA_MASK       0xFFFu
#define SK_IPSEC_CMD(op, tag, sa)                                             \
  ((((op) & SK_IPSEC_CMD_OP_MASK) << SK_IPSEC_CMD_OP_SHIFT) |                 \
   (((tag) & SK_IPSEC_CMD_TAG_MASK) << SK_IPSEC_CMD_TAG_SHIFT) |              \
   (((sa) & SK_IPSEC_CMD_SA_MASK) << SK_IPSEC_CMD_SA_SHIFT))
#define SK_IPSEC_CMD_LKP(op, tag, lai, sa)                                    \
  (SK_IPSEC_CMD(op, tag, sa) |                                                \
   (((lai) & SK_IPSEC_CMD_LAI_MASK) << SK_IPSEC_CMD_LAI_SHIFT))

/* Command ops */
#define SK_IPSEC_OP_INSTALL        1u
#define SK_IPSEC_OP_UNINSTALL      2u
#define SK_IPSEC_OP_INVALIDATE     3u
#define SK_IPSEC_OP_FLUSH          4u
#define SK_IPSEC_OP_LKP_INSERT     5u
#define SK_IPSEC_OP_LKP_DELETE     6u

/* Command completion status */
#define SK_IPSEC_CST_OK            0x00u
#define SK_IPSEC_CST_BAD_OP        0x01u
#define SK_IPSEC_CST_SET_FULL      0x02u
#define SK_IPSEC_CST_NOT_FOUND     0x03u
#define SK_IPSEC_CST_AXI_ERROR     0x04u
#define SK_IPSEC_CST_EXISTS        0x05u

/* Queue depths */
#define SK_IPSEC_CMD_DEPTH         8u
#define SK_IPSEC_EVT_DEPTH         64u

/* Event word, read as EVT_HI:EVT_LO */
#define SK_IPSEC_EVT_TYPE(w)       ((unsigned)(((w) >> 56) & 0xFFu))
#define SK_IPSEC_EVT_SA(w)         ((unsigned)(((w) >> 40) & 0xFFFu))
#define SK_IPSEC_EVT_TAG(w)        ((unsigned)(((w) >> 32) & 0xFFu))
#define SK_IPSEC_EVT_STATUS(w)     ((unsigned)(((w) >> 24) & 0xFFu))
#define SK_IPSEC_EVT_INFO(w)       ((unsigned)((w) & 0xFFFFFFu))

#define SK_IPSEC_EVT_SOFT_EXPIRY   1u
#define SK_IPSEC_EVT_HARD_EXPIRY   2u
#define SK_IPSEC_EVT_SA_FAULT      3u
#define SK_IPSEC_EVT_CMD_DONE      4u

/* Record word on m_axis_rec */
#define SK_IPSEC_REC_TYPE(w)       ((unsigned)(((w) >> 60) & 0xFu))
#define SK_IPSEC_REC_REASON(w)     ((unsigned)(((w) >> 52) & 0xFFu))
#define SK_IPSEC_REC_SA(w)         ((unsigned)(((w) >> 40) & 0xFFFu))
#define SK_IPSEC_REC_ORDINAL(w)    ((unsigned)(((w) >> 24) & 0xFFFFu))
#define SK_IPSEC_REC_LENGTH(w)     ((unsigned)(((w) >> 10) & 0x3FFFu))

#define SK_IPSEC_REC_DROP          1u
#define SK_IPSEC_REC_EXCEPTION     2u

/* Drop and exception reasons */
#define SK_IPSEC_RSN_MALFORMED     0x01u
#define SK_IPSEC_RSN_OVERSIZE      0x02u
#define SK_IPSEC_RSN_FRAGMENT      0x03u
#define SK_IPSEC_RSN_IPV4_OPTIONS  0x04u
#define SK_IPSEC_RSN_IPV6_EXT      0x05u
#define SK_IPSEC_RSN_NO_SA         0x06u
#define SK_IPSEC_RSN_CTX_INVALID   0x07u
#define SK_IPSEC_RSN_NOT_INSTALLED 0x08u
#define SK_IPSEC_RSN_SA_FAULTED    0x09u
#define SK_IPSEC_RSN_SEQ_OVERFLOW  0x0Au
#define SK_IPSEC_RSN_HARD_LIFETIME 0x0Bu
#define SK_IPSEC_RSN_REPLAY        0x0Cu
#define SK_IPSEC_RSN_BELOW_WINDOW  0x0Du
#define SK_IPSEC_RSN_ICV           0x0Eu
#define SK_IPSEC_RSN_PAD           0x0Fu
#define SK_IPSEC_RSN_NEXT_HDR      0x10u
#define SK_IPSEC_RSN_INNER_LEN     0x11u
#define SK_IPSEC_RSN_DUMMY         0x12u
#define SK_IPSEC_RSN_CIPHER        0x13u
#define SK_IPSEC_RSN_ECN           0x14u

/* Per-SA drop counters take drop records from this reason up */
#define SK_IPSEC_SA_DROP_RSN_MIN   SK_IPSEC_RSN_CTX_INVALID

#endif
