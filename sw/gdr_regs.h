/* Geldrop-RDMA registers */

#ifndef GDR_REGS_H
#define GDR_REGS_H

/* Identification */
#define GDR_ID                      0x0000u
#define GDR_ID_VALUE                0x47445241u
#define GDR_VERSION                 0x0004u
#define GDR_VERSION_MAJOR_SHIFT     16
#define GDR_VERSION_MAJOR_MASK      0xFFFF0000u
#define GDR_VERSION_MINOR_SHIFT     8
#define GDR_VERSION_MINOR_MASK      0x0000FF00u
#define GDR_VERSION_TRANSPORT_SHIFT 0
#define GDR_VERSION_TRANSPORT_MASK  0x000000FFu

/* Control and status */
#define GDR_CONTROL                 0x0008u
#define GDR_CONTROL_ENABLE          0x00000001u
#define GDR_CONTROL_CLEAR_COUNTERS  0x00000002u
#define GDR_STATUS                  0x000Cu
#define GDR_STATUS_INIT_DONE        0x00000001u
#define GDR_STATUS_DMA_ERROR        0x00000002u

/* Local addresses */
#define GDR_MAC_LO                  0x0010u
#define GDR_MAC_HI                  0x0014u
#define GDR_MAC_HI_MASK             0x0000FFFFu
#define GDR_IPV4                    0x0018u
#define GDR_IPV6(n)                 (0x0020u + 4u * (unsigned)(n))
#define GDR_UDP_PORT                0x0030u
#define GDR_UDP_PORT_MASK           0x0000FFFFu
#define GDR_UDP_PORT_DEFAULT        0x4744u

/* Context base */
#define GDR_QPC_BASE_LO             0x0040u
#define GDR_QPC_BASE_LO_MASK        0xFFFFFF00u
#define GDR_QPC_BASE_HI             0x0044u
#define GDR_QPC_LINE_BYTES          256u

/* QP commands */
#define GDR_QP_CMD                  0x0048u
#define GDR_QP_CMD_QPN_SHIFT        0
#define GDR_QP_CMD_QPN_MASK         0x0000FFFFu
#define GDR_QP_CMD_CMD_SHIFT        16
#define GDR_QP_CMD_CMD_MASK         0x00030000u
#define GDR_QP_CMD_LOAD             0u
#define GDR_QP_CMD_MODIFY           1u
#define GDR_QP_CMD_DESTROY          2u
#define GDR_QP_CMD_STATUS           0x004Cu
#define GDR_QP_CMD_STATUS_BUSY      0x00000001u
#define GDR_QP_CMD_STATUS_ERROR     0x00000002u

/* Failed context fills */
#define GDR_CTX_ERR_QPN             0x0074u
#define GDR_CTX_ERR_QPN_MASK        0x0000FFFFu
#define GDR_CTX_ERR_STATUS          0x0078u
#define GDR_CTX_ERR_STATUS_VALID    0x00000001u
#define GDR_CTX_ERR_STATUS_MORE     0x00000002u
#define GDR_CTX_ERR_VECTOR          0x007Cu
#define GDR_CTX_ERR_VECTOR_MASK     0x000000FFu
#define GDR_CTX_ERR_VECTOR_ENABLE   0x00000100u

/* Protocol timing */
#define GDR_ACK_COUNT               0x0050u
#define GDR_ACK_COUNT_MASK          0x000000FFu
#define GDR_ACK_TIME                0x0054u
#define GDR_ACK_TIME_MASK           0x0000FFFFu
#define GDR_CNP_INTERVAL            0x0058u
#define GDR_CNP_INTERVAL_MASK       0x0000FFFFu
#define GDR_TIMER_TICK              0x005Cu
#define GDR_TIMER_TICK_MASK         0x0000FFFFu

/* Rate limiter */
#define GDR_RL_CUT                  0x0060u
#define GDR_RL_CUT_MASK             0x000000FFu
#define GDR_RL_STEP                 0x0064u
#define GDR_RL_PERIOD               0x0068u
#define GDR_RL_PERIOD_MASK          0x0000001Fu
#define GDR_RL_MAX_RATE             0x006Cu
#define GDR_RL_BURST                0x0070u

/* Indirect tables */
#define GDR_TBL_SELECT              0x0080u
#define GDR_TBL_SELECT_MASK         0x00000003u
#define GDR_TBL_REGION              0u
#define GDR_TBL_CQ                  1u
#define GDR_TBL_MSI                 2u
#define GDR_TBL_INDEX               0x0084u
#define GDR_TBL_INDEX_MASK          0x000003FFu
#define GDR_TBL_CMD                 0x0088u
#define GDR_TBL_CMD_READ            1u
#define GDR_TBL_CMD_WRITE           2u
#define GDR_TBL_STATUS              0x008Cu
#define GDR_TBL_STATUS_BUSY         0x00000001u
#define GDR_TBL_STATUS_ERROR        0x00000002u
#define GDR_TBL_DATA(n)             (0x0090u + 4u * (unsigned)(n))
#define GDR_TBL_DATA_WORDS          8u

/* Region entry words */
#define GDR_REGION_W0_VALID         0x00000001u
#define GDR_REGION_W0_LOCAL_WRITE   0x00000002u
#define GDR_REGION_W0_REMOTE_WRITE  0x00000004u
#define GDR_REGION_W0_REMOTE_READ   0x00000008u
#define GDR_REGION_W0_REMOTE_ATOMIC 0x00000010u
#define GDR_REGION_W0_PAGE_2M       0x00000020u
#define GDR_REGION_W0_PD_SHIFT      16
#define GDR_REGION_W0_PD_MASK       0xFFFF0000u
#define GDR_REGION_W1_KEY_TAG_MASK  0xFFFFFC00u
#define GDR_REGION_W_BASE_LO        2u
#define GDR_REGION_W_BASE_HI        3u
#define GDR_REGION_W_LENGTH_LO      4u
#define GDR_REGION_W_LENGTH_HI      5u
#define GDR_REGION_W_PT_BASE_LO     6u
#define GDR_REGION_W_PT_BASE_HI     7u
#define GDR_REGIONS                 1024u
#define GDR_KEY_INDEX_MASK          0x000003FFu

/* CQ entry words */
#define GDR_CQ_W0_VALID             0x00000001u
#define GDR_CQ_W0_LOG_SIZE_SHIFT    8
#define GDR_CQ_W0_LOG_SIZE_MASK     0x00000F00u
#define GDR_CQ_W0_VECTOR_SHIFT      16
#define GDR_CQ_W0_VECTOR_MASK       0x00FF0000u
#define GDR_CQ_W1_BASE_LO_MASK      0xFFFFFFC0u
#define GDR_CQ_W_BASE_HI            2u
#define GDR_CQ_W3_WRITTEN_MASK      0x0000FFFFu
#define GDR_CQ_W3_ARMED             0x00010000u
#define GDR_CQ_W3_OVERFLOW          0x00020000u
#define GDR_CQ_W4_CONSUMER_MASK     0x0000FFFFu
#define GDR_CQS                     256u

/* MSI entry words */
#define GDR_MSI_W0_ADDR_LO_MASK     0xFFFFFFFCu
#define GDR_MSI_W_ADDR_HI           1u
#define GDR_MSI_W_DATA              2u
#define GDR_MSI_W3_MASK             0x00000001u
#define GDR_MSI_W3_PENDING          0x00000002u
#define GDR_MSI_VECTORS             256u

/* Receive drop counters, one per drop code */
#define GDR_RX_DROP(code)           (0x0100u + 4u * (unsigned)(code))
#define GDR_DROP_MAC_ERR            0u
#define GDR_DROP_RUNT               1u
#define GDR_DROP_ETHERTYPE          2u
#define GDR_DROP_DST_MAC            3u
#define GDR_DROP_DST_IP             4u
#define GDR_DROP_IPV4_HDR           5u
#define GDR_DROP_IPV4_CSUM          6u
#define GDR_DROP_IPV4_FRAG          7u
#define GDR_DROP_IPV6_NEXT          8u
#define GDR_DROP_UDP_PORT           9u
#define GDR_DROP_LENGTH             10u
#define GDR_DROP_VERSION            11u
#define GDR_DROP_OPCODE             12u
#define GDR_DROP_HDR_CSUM           13u
#define GDR_DROP_CRC                14u
#define GDR_DROP_QPN_RANGE          15u
#define GDR_DROP_BUF_FULL           16u
#define GDR_DROP_REASONS            17u

/* Traffic, cache and error counters */
#define GDR_RX_PACKETS              0x0180u
#define GDR_RX_BYTES_LO             0x0184u
#define GDR_RX_BYTES_HI             0x0188u
#define GDR_TX_PACKETS              0x018Cu
#define GDR_TX_BYTES_LO             0x0190u
#define GDR_TX_BYTES_HI             0x0194u
#define GDR_ACK_TX                  0x0198u
#define GDR_NAK_TX                  0x019Cu
#define GDR_CNP_TX                  0x01A0u
#define GDR_ACK_RX                  0x01A4u
#define GDR_NAK_RX                  0x01A8u
#define GDR_CNP_RX                  0x01ACu
#define GDR_RETX_PACKETS            0x01B0u
#define GDR_TIMEOUTS                0x01B4u
#define GDR_CACHE_HITS              0x01B8u
#define GDR_CACHE_MISSES            0x01BCu
#define GDR_CACHE_EVICTIONS         0x01C0u
#define GDR_CACHE_WRITEBACKS        0x01C4u
#define GDR_CACHE_DROP_POOL         0x01C8u
#define GDR_CACHE_DROP_MISS         0x01CCu
#define GDR_RX_DROP_WINDOW          0x01D0u
#define GDR_RX_DUPLICATES           0x01D4u
#define GDR_RX_DROP_QP_STATE        0x01D8u
#define GDR_RX_DROP_NO_BITMAP       0x01DCu
#define GDR_RX_DROP_RESOURCE        0x01E0u
#define GDR_RX_DROP_RNR             0x01E4u
#define GDR_RX_ACCESS_ERRORS        0x01E8u
#define GDR_RX_STALE                0x01ECu
#define GDR_CQ_OVERFLOWS            0x01F0u
#define GDR_QP_ERRORS               0x01F4u
#define GDR_RETX_FALLBACKS          0x01F8u

/* Pool levels, free entries in bits 15:0 */
#define GDR_FREE_RSP_BITMAPS        0x0200u
#define GDR_FREE_REQ_BITMAPS        0x0204u
#define GDR_FREE_MSG_ENDS           0x0208u
#define GDR_FREE_RECV_WQES          0x020Cu
#define GDR_FREE_READ_RSPS          0x0210u
#define GDR_FREE_COUNT_MASK         0x0000FFFFu

/* Doorbell window */
#define GDR_DB_KIND_SHIFT           22
#define GDR_DB_QPN_SHIFT            6
#define GDR_DB_SQ                   0u
#define GDR_DB_SQ_INLINE            1u
#define GDR_DB_RQ                   2u
#define GDR_DB_CQ                   3u
#define GDR_DB_ADDR(kind, qpn) \
  (((unsigned)(kind) << GDR_DB_KIND_SHIFT) | ((unsigned)(qpn) << GDR_DB_QPN_SHIFT))
#define GDR_DB_CQ_ARM               0x01u

#endif
