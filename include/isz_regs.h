/* Isonzo-RDMA register map */

#ifndef ISZ_REGS_H
#define ISZ_REGS_H

/* Identification and control */
#define ISZ_ID                          0x0000u
#define ISZ_ID_VALUE                    0x49535A00u
#define ISZ_VERSION                     0x0004u
#define ISZ_VERSION_VALUE               0x00010000u
#define ISZ_VERSION_MINOR_SHIFT         0
#define ISZ_VERSION_MINOR_MASK          0x0000FFFFu
#define ISZ_VERSION_MAJOR_SHIFT         16
#define ISZ_VERSION_MAJOR_MASK          0xFFFF0000u
#define ISZ_CONFIG                      0x0008u
#define ISZ_CONFIG_CONNS_SHIFT          0
#define ISZ_CONFIG_CONNS_MASK           0x0000FFFFu
#define ISZ_CONFIG_POOL_SHIFT           16
#define ISZ_CONFIG_POOL_MASK            0xFFFF0000u
#define ISZ_STATUS                      0x000Cu
#define ISZ_STATUS_INIT_DONE_SHIFT      0
#define ISZ_STATUS_INIT_DONE_MASK       0x00000001u
#define ISZ_CONTROL                     0x0010u
#define ISZ_CONTROL_CNT_CLEAR_SHIFT     0
#define ISZ_CONTROL_CNT_CLEAR_MASK      0x00000001u

/* Connection command staging */
#define ISZ_CMD_PEER                    0x0100u
#define ISZ_CMD_PEER_CONN_SHIFT         0
#define ISZ_CMD_PEER_CONN_MASK          0x0000FFFFu
#define ISZ_CMD_FLAGS                   0x0104u
#define ISZ_CMD_FLAGS_ORDERED_SHIFT     0
#define ISZ_CMD_FLAGS_ORDERED_MASK      0x00000001u
#define ISZ_CMD_CWND                    0x0108u
#define ISZ_CMD_CWND_SHIFT              0
#define ISZ_CMD_CWND_MASK               0x00FFFFFFu
#define ISZ_CMD_FABRIC_TARGET           0x010Cu
#define ISZ_CMD_FABRIC_TARGET_SHIFT     0
#define ISZ_CMD_FABRIC_TARGET_MASK      0x00003FFFu
#define ISZ_CMD_ENDPOINT_TARGET         0x0110u
#define ISZ_CMD_ENDPOINT_TARGET_SHIFT   0
#define ISZ_CMD_ENDPOINT_TARGET_MASK    0x00003FFFu

/* Initial PSNs of a set-up */
#define ISZ_CMD_SEND_PSN                0x0150u
#define ISZ_CMD_SEND_PSN_SHIFT          0
#define ISZ_CMD_SEND_PSN_MASK           0x00FFFFFFu
#define ISZ_CMD_SEND_REQ_PSN            0x0154u
#define ISZ_CMD_SEND_REQ_PSN_SHIFT      0
#define ISZ_CMD_SEND_REQ_PSN_MASK       0x00FFFFFFu
#define ISZ_CMD_RECV_PSN                0x0158u
#define ISZ_CMD_RECV_PSN_SHIFT          0
#define ISZ_CMD_RECV_PSN_MASK           0x00FFFFFFu
#define ISZ_CMD_RECV_REQ_PSN            0x015Cu
#define ISZ_CMD_RECV_REQ_PSN_SHIFT      0
#define ISZ_CMD_RECV_REQ_PSN_MASK       0x00FFFFFFu

/* Connection command */
#define ISZ_COMMAND                     0x0114u
#define ISZ_COMMAND_OPCODE_SHIFT        0
#define ISZ_COMMAND_OPCODE_MASK         0x00000007u
#define ISZ_COMMAND_CONN_SHIFT          16
#define ISZ_COMMAND_CONN_MASK           0x07FF0000u
#define ISZ_COMMAND_ERROR_SHIFT         30
#define ISZ_COMMAND_ERROR_MASK          0x40000000u
#define ISZ_COMMAND_BUSY_SHIFT          31
#define ISZ_COMMAND_BUSY_MASK           0x80000000u
#define ISZ_OPCODE_SETUP                1u
#define ISZ_OPCODE_MODIFY               2u
#define ISZ_OPCODE_TEARDOWN             3u
#define ISZ_OPCODE_READ                 4u

/* Command results */
#define ISZ_RES_CTL                     0x0120u
#define ISZ_RES_CTL_STATE_SHIFT         0
#define ISZ_RES_CTL_STATE_MASK          0x00000003u
#define ISZ_RES_CTL_ORDERED_SHIFT       4
#define ISZ_RES_CTL_ORDERED_MASK        0x00000010u
#define ISZ_RES_CTL_GEN_SHIFT           8
#define ISZ_RES_CTL_GEN_MASK            0x0000FF00u
#define ISZ_RES_CTL_PEER_SHIFT          16
#define ISZ_RES_CTL_PEER_MASK           0xFFFF0000u
#define ISZ_RES_NEXT_PSN                0x0124u
#define ISZ_RES_NEXT_REQ_PSN            0x0128u
#define ISZ_RES_PEER_RCV_BASE           0x012Cu
#define ISZ_RES_PEER_ACK_BASE           0x0130u
#define ISZ_RES_PEER_REQ_BASE           0x0134u
#define ISZ_RES_RCV_BASE                0x0138u
#define ISZ_RES_ACK_BASE                0x013Cu
#define ISZ_RES_REQ_BASE                0x0140u
#define ISZ_PSN_SHIFT                   0
#define ISZ_PSN_MASK                    0x00FFFFFFu

/* Connection states */
#define ISZ_STATE_IDLE                  0u
#define ISZ_STATE_ACTIVE                1u
#define ISZ_STATE_RECLAIMING            2u
#define ISZ_STATE_ERROR                 3u

/* Global parameters */
#define ISZ_ACK_COUNT                   0x0200u
#define ISZ_ACK_COUNT_SHIFT             0
#define ISZ_ACK_COUNT_MASK              0x000000FFu
#define ISZ_ACK_TIMEOUT                 0x0204u
#define ISZ_ACK_TIMEOUT_SHIFT           0
#define ISZ_ACK_TIMEOUT_MASK            0x00FFFFFFu
#define ISZ_REORDER_WINDOW              0x0208u
#define ISZ_REORDER_WINDOW_SHIFT        0
#define ISZ_REORDER_WINDOW_MASK         0x00FFFFFFu
#define ISZ_RTO_MIN                     0x020Cu
#define ISZ_RTO_MIN_SHIFT               0
#define ISZ_RTO_MIN_MASK                0x00FFFFFFu
#define ISZ_PROBE_MIN                   0x0210u
#define ISZ_PROBE_MIN_SHIFT             0
#define ISZ_PROBE_MIN_MASK              0x00FFFFFFu
#define ISZ_RETX_LIMIT                  0x0214u
#define ISZ_RETX_LIMIT_SHIFT            0
#define ISZ_RETX_LIMIT_MASK             0x0000000Fu
#define ISZ_LOST_NACK_TIMEOUT           0x0218u
#define ISZ_LOST_NACK_TIMEOUT_SHIFT     0
#define ISZ_LOST_NACK_TIMEOUT_MASK      0x00FFFFFFu
#define ISZ_RECLAIM_TIMEOUT             0x021Cu
#define ISZ_RECLAIM_TIMEOUT_SHIFT       0
#define ISZ_RECLAIM_TIMEOUT_MASK        0xFFFFFFFFu
#define ISZ_DESC_REQ_RESERVE            0x0220u
#define ISZ_ITT_PUSH_RESERVE            0x0224u
#define ISZ_TTT_ORDER_RESERVE           0x0228u
#define ISZ_RESERVE_SHIFT               0
#define ISZ_RESERVE_MASK                0x00003FFFu

/* Reset values of the global parameters */
#define ISZ_ACK_COUNT_RESET             8u
#define ISZ_ACK_TIMEOUT_RESET           2000u
#define ISZ_REORDER_WINDOW_RESET        4000u
#define ISZ_RTO_MIN_RESET               20000u
#define ISZ_PROBE_MIN_RESET             10000u
#define ISZ_RETX_LIMIT_RESET            7u
#define ISZ_LOST_NACK_TIMEOUT_RESET     50000u
#define ISZ_RECLAIM_TIMEOUT_RESET       10000000u
#define ISZ_DESC_REQ_RESERVE_RESET(pool)  ((pool) / 8u)
#define ISZ_ITT_PUSH_RESERVE_RESET(pool)  ((pool) / 8u)
#define ISZ_TTT_ORDER_RESERVE_RESET(pool) ((pool) / 4u)

/* Rate-update parameters */
#define ISZ_RUE_BASE                    0x0300u
#define ISZ_RUE_END                     0x03FCu
#define ISZ_RUE_CWND_MIN                0x0300u
#define ISZ_RUE_CWND_MIN_SHIFT          0
#define ISZ_RUE_CWND_MIN_MASK           0x00FFFFFFu
#define ISZ_RUE_CWND_MAX                0x0304u
#define ISZ_RUE_CWND_MAX_SHIFT          0
#define ISZ_RUE_CWND_MAX_MASK           0x00FFFFFFu
#define ISZ_RUE_INCREASE                0x0308u
#define ISZ_RUE_INCREASE_ADDITIVE_SHIFT 0
#define ISZ_RUE_INCREASE_ADDITIVE_MASK  0x0000FFFFu
#define ISZ_RUE_INCREASE_MAX_DECREASE_SHIFT 16
#define ISZ_RUE_INCREASE_MAX_DECREASE_MASK  0xFFFF0000u
#define ISZ_RUE_GAIN                    0x030Cu
#define ISZ_RUE_GAIN_FABRIC_SHIFT       0
#define ISZ_RUE_GAIN_FABRIC_MASK        0x0000FFFFu
#define ISZ_RUE_GAIN_ENDPOINT_SHIFT     16
#define ISZ_RUE_GAIN_ENDPOINT_MASK      0xFFFF0000u
#define ISZ_RUE_FLAGS                   0x0310u
#define ISZ_RUE_FLAGS_ONCE_PER_RTT_SHIFT 0
#define ISZ_RUE_FLAGS_ONCE_PER_RTT_MASK 0x00000001u

/* Reset values of the rate-update parameters */
#define ISZ_RUE_CWND_MIN_RESET          1024u
#define ISZ_RUE_CWND_MAX_RESET          8388608u
#define ISZ_RUE_INCREASE_RESET          0x80001000u
#define ISZ_RUE_GAIN_RESET              0x053E029Fu
#define ISZ_RUE_FLAGS_RESET             1u

/* Pool levels */
#define ISZ_DESC_LEVEL                  0x0400u
#define ISZ_ITT_LEVEL                   0x0404u
#define ISZ_TTT_LEVEL                   0x0408u
#define ISZ_LEVEL_SHIFT                 0
#define ISZ_LEVEL_MASK                  0x00003FFFu

/* Error queue */
#define ISZ_ERRQ_DEPTH                  64u
#define ISZ_ERRQ_COUNT                  0x0500u
#define ISZ_ERRQ_COUNT_SHIFT            0
#define ISZ_ERRQ_COUNT_MASK             0x0000007Fu
#define ISZ_ERRQ_CTRL                   0x0504u
#define ISZ_ERRQ_CTRL_IRQ_ENABLE_SHIFT  0
#define ISZ_ERRQ_CTRL_IRQ_ENABLE_MASK   0x00000001u
#define ISZ_ERRQ_CTRL_OVERFLOW_SHIFT    1
#define ISZ_ERRQ_CTRL_OVERFLOW_MASK     0x00000002u
#define ISZ_ERRQ_POP                    0x0508u
#define ISZ_ERRQ_DATA0                  0x0510u
#define ISZ_ERRQ_DATA1                  0x0514u
#define ISZ_ERRQ_DATA2                  0x0518u
#define ISZ_ERRQ_DATA3                  0x051Cu
#define ISZ_ERRQ_DATA0_CODE_SHIFT       0
#define ISZ_ERRQ_DATA0_CODE_MASK        0x0000000Fu
#define ISZ_ERRQ_DATA0_CONN_SHIFT       16
#define ISZ_ERRQ_DATA0_CONN_MASK        0x07FF0000u
#define ISZ_ERRQ_DATA1_PSN_SHIFT        0
#define ISZ_ERRQ_DATA1_PSN_MASK         0x00FFFFFFu
#define ISZ_ERRQ_DATA2_RSN_SHIFT        0
#define ISZ_ERRQ_DATA2_RSN_MASK         0x00FFFFFFu
#define ISZ_ERRQ_DATA3_STAMP_SHIFT      0
#define ISZ_ERRQ_DATA3_STAMP_MASK       0xFFFFFFFFu

/* Error-queue codes */
#define ISZ_EQ_RETRY_LIMIT              1u
#define ISZ_EQ_RECLAIMED                2u
#define ISZ_EQ_RESYNC_SENT              3u
#define ISZ_EQ_RESYNC_RECEIVED          4u
#define ISZ_EQ_RESYNC_FAILED            5u

/* Counters */
#define ISZ_CNT_BASE                    0x0600u
#define ISZ_CNT(index)                  (ISZ_CNT_BASE + 4u * (index))
#define ISZ_CNT_RX_DROP_NO_SLOT         0u
#define ISZ_CNT_RX_DROP_NO_TTT          1u
#define ISZ_CNT_RX_DROP_BAD_CONN        2u
#define ISZ_CNT_RX_DROP_ORDER           3u
#define ISZ_CNT_RX_DUPLICATE            4u
#define ISZ_CNT_RX_OUT_OF_WINDOW        5u
#define ISZ_CNT_STALE_ANSWER            6u
#define ISZ_CNT_RETRANSMIT              7u
#define ISZ_CNT_NACK_SENT               8u
#define ISZ_CNT_NACK_RECEIVED           9u
#define ISZ_CNT_RESYNC_SENT             10u
#define ISZ_CNT_RESYNC_RECEIVED         11u
#define ISZ_CNT_TX_PACKETS              12u
#define ISZ_CNT_RX_PACKETS              13u
#define ISZ_CNT_STALE_RATE              14u
#define ISZ_CNT_STALE_TIMER             15u
#define ISZ_NUM_COUNTERS                16u

/* Completion statuses */
#define ISZ_ST_SUCCESS                  0u
#define ISZ_ST_CIE                      1u
#define ISZ_ST_RETRY_EXHAUSTED          2u
#define ISZ_ST_RECLAIMED                3u
#define ISZ_ST_TORN_DOWN                4u
#define ISZ_ST_NOT_ACTIVE               5u

#endif
