/* Register map of the Korea-D2D package link (APB3, 32-bit, byte offsets) */

#ifndef KOR_PLINK_REGS_H
#define KOR_PLINK_REGS_H

#define KOR_PLINK_NUM_LANES             4u

/* Identification */
#define KOR_PLINK_ID                    0x000u
#define KOR_PLINK_ID_RESET              0x4B504C4Bu /* "KPLK" */

#define KOR_PLINK_VERSION               0x004u
#define KOR_PLINK_VERSION_RESET         0x00010000u

/* Control. Every write also writes ENABLE, so commands are written with it (0x3, 0x5). */
#define KOR_PLINK_CTRL                  0x008u
#define KOR_PLINK_CTRL_ENABLE           (1u << 0)
#define KOR_PLINK_CTRL_RETRAIN          (1u << 1)
#define KOR_PLINK_CTRL_CLEAR_COUNTERS   (1u << 2)
#define KOR_PLINK_CTRL_RESET            0x00000001u

/* Link controller status, read live */
#define KOR_PLINK_STATUS                0x00Cu
#define KOR_PLINK_STATUS_STATE_SHIFT    0
#define KOR_PLINK_STATUS_STATE_MASK     (0x7u << 0)
#define KOR_PLINK_STATUS_LINK_UP        (1u << 3)
#define KOR_PLINK_STATUS_RX_REVERSED    (1u << 4)
#define KOR_PLINK_STATUS_RX_TRAINED     (1u << 5)
#define KOR_PLINK_STATUS_LANE_FAIL_SHIFT 8
#define KOR_PLINK_STATUS_LANE_FAIL_MASK (0xFu << 8)

/* Link states in STATUS_STATE */
#define KOR_PLINK_STATE_DISABLED        0u
#define KOR_PLINK_STATE_TRAIN           1u
#define KOR_PLINK_STATE_READY           2u
#define KOR_PLINK_STATE_COUNTDOWN       3u
#define KOR_PLINK_STATE_FLIT            4u
#define KOR_PLINK_STATE_RETRAIN         5u
#define KOR_PLINK_STATE_DOWN            7u

/* Interrupts: status bits are cleared by writing 1 */
#define KOR_PLINK_INT_STATUS            0x010u
#define KOR_PLINK_INT_STATUS_RESET      0x00000000u
#define KOR_PLINK_INT_ENABLE            0x014u
#define KOR_PLINK_INT_ENABLE_RESET      0x00000000u
#define KOR_PLINK_INT_LINK_UP           (1u << 0)
#define KOR_PLINK_INT_LINK_DOWN         (1u << 1)
#define KOR_PLINK_INT_TRAINING_FAILED   (1u << 2)
#define KOR_PLINK_INT_RETRAIN           (1u << 3)
#define KOR_PLINK_INT_COLD_RESTART      (1u << 4)
#define KOR_PLINK_INT_PROTOCOL_ERROR    (1u << 5)
#define KOR_PLINK_INT_UNCORRECTABLE     (1u << 6)
#define KOR_PLINK_INT_THRESHOLD         (1u << 7)
#define KOR_PLINK_INT_REQUEST_TIMEOUT   (1u << 8)
#define KOR_PLINK_INT_REPLAY_TIMEOUT    (1u << 9)
#define KOR_PLINK_INT_ALL               0x000003FFu

/* Bit l: RX lane l reached THRESHOLD in a window, cleared by writing 1 */
#define KOR_PLINK_LANE_STATUS           0x018u
#define KOR_PLINK_LANE_STATUS_LANE_SHIFT 0
#define KOR_PLINK_LANE_STATUS_LANE_MASK (0xFu << 0)
#define KOR_PLINK_LANE_STATUS_LANE_BIT(l) (1u << (l))
#define KOR_PLINK_LANE_STATUS_RESET     0x00000000u

/* Arbitration. The arbiter takes a weight of 0 as 1. */
#define KOR_PLINK_WEIGHT                0x01Cu
#define KOR_PLINK_WEIGHT_CELL0_SHIFT    0
#define KOR_PLINK_WEIGHT_CELL0_MASK     (0xFFu << 0)
#define KOR_PLINK_WEIGHT_CELL1_SHIFT    8
#define KOR_PLINK_WEIGHT_CELL1_MASK     (0xFFu << 8)
#define KOR_PLINK_WEIGHT_RESET          0x00000101u

/* Control token rate in 1/256 byte per cycle */
#define KOR_PLINK_BUCKET_RATE           0x020u
#define KOR_PLINK_BUCKET_RATE_MASK      (0xFFFFu << 0)
#define KOR_PLINK_BUCKET_RATE_RESET     0x00000800u

/* Control bucket depth in bytes */
#define KOR_PLINK_BUCKET_DEPTH          0x024u
#define KOR_PLINK_BUCKET_DEPTH_MASK     (0xFFFFu << 0)
#define KOR_PLINK_BUCKET_DEPTH_RESET    0x00000200u

/* Replay timers in cycles and the retrain limit in flits, 0 used as 1 */
#define KOR_PLINK_REQUEST_TIMEOUT       0x028u
#define KOR_PLINK_REQUEST_TIMEOUT_MASK  (0xFFFFu << 0)
#define KOR_PLINK_REQUEST_TIMEOUT_RESET 0x00000100u

#define KOR_PLINK_REPLAY_TIMEOUT        0x02Cu
#define KOR_PLINK_REPLAY_TIMEOUT_MASK   (0xFFFFu << 0)
#define KOR_PLINK_REPLAY_TIMEOUT_RESET  0x00000400u

#define KOR_PLINK_RETRAIN_LIMIT         0x030u
#define KOR_PLINK_RETRAIN_LIMIT_MASK    (0xFFFFu << 0)
#define KOR_PLINK_RETRAIN_LIMIT_RESET   0x00000010u

/* Lane statistics: window length in decoded flits and threshold in corrected bytes, 0 used as 1 */
#define KOR_PLINK_WINDOW                0x034u
#define KOR_PLINK_WINDOW_MASK           (0xFFFFFFu << 0)
#define KOR_PLINK_WINDOW_RESET          0x00001000u

#define KOR_PLINK_THRESHOLD             0x038u
#define KOR_PLINK_THRESHOLD_MASK        (0xFFFFu << 0)
#define KOR_PLINK_THRESHOLD_RESET       0x00000400u

/* Per-lane counts, l from 0 to 3. LANE_CORRECTED is cleared by a write of any data. */
#define KOR_PLINK_LANE_CORRECTED(l)     (0x080u + 4u * (l))
#define KOR_PLINK_LANE_CORRECTED_RESET  0u
#define KOR_PLINK_LANE_WINDOW(l)        (0x090u + 4u * (l))
#define KOR_PLINK_LANE_WINDOW_MASK      (0xFFFFu << 0)
#define KOR_PLINK_LANE_WINDOW_RESET     0u

/* Event counters: 32-bit, saturating, cleared by a write of any data or by CTRL_CLEAR_COUNTERS */
#define KOR_PLINK_UNCORRECTABLE         0x100u
#define KOR_PLINK_UNCORRECTABLE_RESET   0u
#define KOR_PLINK_RX_FLITS              0x104u
#define KOR_PLINK_RX_FLITS_RESET        0u
#define KOR_PLINK_CRC_REJECTS           0x108u
#define KOR_PLINK_CRC_REJECTS_RESET     0u
#define KOR_PLINK_FEC_REJECTS           0x10Cu
#define KOR_PLINK_FEC_REJECTS_RESET     0u
#define KOR_PLINK_TX_DATA               0x110u
#define KOR_PLINK_TX_DATA_RESET         0u
#define KOR_PLINK_TX_REPLAYS            0x114u
#define KOR_PLINK_TX_REPLAYS_RESET      0u
#define KOR_PLINK_RX_DATA               0x118u
#define KOR_PLINK_RX_DATA_RESET         0u
#define KOR_PLINK_RX_DUPLICATES         0x11Cu
#define KOR_PLINK_RX_DUPLICATES_RESET   0u
#define KOR_PLINK_REQ_SENT              0x120u
#define KOR_PLINK_REQ_SENT_RESET        0u
#define KOR_PLINK_REQ_QUEUED            0x124u
#define KOR_PLINK_REQ_QUEUED_RESET      0u
#define KOR_PLINK_REQ_DROPPED           0x128u
#define KOR_PLINK_REQ_DROPPED_RESET     0u
#define KOR_PLINK_REQ_TIMEOUTS          0x12Cu
#define KOR_PLINK_REQ_TIMEOUTS_RESET    0u
#define KOR_PLINK_REPLAY_TIMEOUTS       0x130u
#define KOR_PLINK_REPLAY_TIMEOUTS_RESET 0u
#define KOR_PLINK_RETRAINS              0x134u
#define KOR_PLINK_RETRAINS_RESET        0u
#define KOR_PLINK_COLD_RESTARTS         0x138u
#define KOR_PLINK_COLD_RESTARTS_RESET   0u
#define KOR_PLINK_FLUSH_DROPPED         0x13Cu
#define KOR_PLINK_FLUSH_DROPPED_RESET   0u

/* Protocol errors by kind */
#define KOR_PLINK_ACK_ERRORS            0x140u
#define KOR_PLINK_ACK_ERRORS_RESET      0u
#define KOR_PLINK_REQ_ERRORS            0x144u
#define KOR_PLINK_REQ_ERRORS_RESET      0u
#define KOR_PLINK_SEQ_ERRORS            0x148u
#define KOR_PLINK_SEQ_ERRORS_RESET      0u
#define KOR_PLINK_PLACE_ERRORS          0x14Cu
#define KOR_PLINK_PLACE_ERRORS_RESET    0u
#define KOR_PLINK_CREDIT_ERRORS         0x150u
#define KOR_PLINK_CREDIT_ERRORS_RESET   0u

#endif /* KOR_PLINK_REGS_H */
