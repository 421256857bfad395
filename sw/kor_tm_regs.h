/* Register map of the Korea-D2D traffic manager (APB3, 32-bit, byte offsets) */

#ifndef KOR_TM_REGS_H
#define KOR_TM_REGS_H

/* Sizes */
#define KOR_TM_NUM_PORTS            2u
#define KOR_TM_NUM_PRIOS            8u
#define KOR_TM_NUM_PGS              16u
#define KOR_TM_NUM_QUEUES           16u
#define KOR_TM_BUFFER_UNITS         1024u
#define KOR_TM_UNIT_BYTES           128u

/* PG and queue numbers: g = 8 * port + priority, q = 8 * port + priority */
#define KOR_TM_INDEX(port, prio)    (8u * (port) + (prio))

/* Identification */
#define KOR_TM_ID                   0x000u
#define KOR_TM_ID_RESET             0x4B544D47u /* "KTMG" */

#define KOR_TM_VERSION              0x004u
#define KOR_TM_VERSION_RESET        0x00010000u

#define KOR_TM_BUILD                0x008u
#define KOR_TM_BUILD_UNITS_SHIFT    0
#define KOR_TM_BUILD_UNITS_MASK     (0xFFFFu << 0)
#define KOR_TM_BUILD_PAUSE_RESPONSE_SHIFT 16
#define KOR_TM_BUILD_PAUSE_RESPONSE_MASK  (0xFFu << 16)

/* Control and status */
#define KOR_TM_CTRL                 0x00Cu
#define KOR_TM_CTRL_PORT_ENABLE(p)  (1u << (p))
#define KOR_TM_CTRL_RESET           0x00000003u

#define KOR_TM_FLUSH                0x010u
#define KOR_TM_FLUSH_PORT(p)        (1u << (p))

#define KOR_TM_STATUS               0x014u
#define KOR_TM_STATUS_FLUSH_BUSY_MASK (0x3u << 0)
#define KOR_TM_STATUS_FLUSH_BUSY(p) (1u << (p))
#define KOR_TM_STATUS_DISCARD_BUSY  (1u << 2)
#define KOR_TM_STATUS_RESET         0x00000000u

/* Maximum cell length in bytes, 0 taken as 1 */
#define KOR_TM_MAX_LENGTH           0x018u
#define KOR_TM_MAX_LENGTH_MASK      (0x3FFFu << 0)
#define KOR_TM_MAX_LENGTH_RESET     0x00002400u

/* Buffer settings in units. H is the headroom of a lossless PG for a build's
   PAUSE_RESPONSE and the default MAX_LENGTH. */
#define KOR_TM_PAUSE_RESPONSE_DEFAULT 32u
#define KOR_TM_HEADROOM_UNITS(pause_response) \
    ((pause_response) + 8u + (KOR_TM_MAX_LENGTH_RESET + 127u) / 128u)

#define KOR_TM_HEADROOM_POOL        0x01Cu
#define KOR_TM_HEADROOM_POOL_MASK   (0x7FFu << 0)
#define KOR_TM_HEADROOM_POOL_RESET(pause_response) (2u * KOR_TM_HEADROOM_UNITS(pause_response))

#define KOR_TM_RESERVE              0x020u
#define KOR_TM_RESERVE_MASK         (0x7FFu << 0)
#define KOR_TM_RESERVE_RESET        0x00000090u

/* Buffer accounting, read only */
#define KOR_TM_SHARED_SIZE          0x024u
#define KOR_TM_SHARED_SIZE_MASK     (0x7FFu << 0)
#define KOR_TM_SHARED_SIZE_RESET    528u /* with PAUSE_RESPONSE at 32 */

#define KOR_TM_SHARED_USED          0x028u
#define KOR_TM_SHARED_USED_MASK     (0x7FFu << 0)
#define KOR_TM_SHARED_USED_RESET    0u

#define KOR_TM_HEADROOM_USED        0x02Cu
#define KOR_TM_HEADROOM_USED_MASK   (0x7FFu << 0)
#define KOR_TM_HEADROOM_USED_RESET  0u

#define KOR_TM_FREE_UNITS           0x030u
#define KOR_TM_FREE_UNITS_MASK      (0x7FFu << 0)
#define KOR_TM_FREE_UNITS_RESET     1024u

/* Lowest FREE_UNITS, restarted by a write of any data */
#define KOR_TM_FREE_LOW             0x034u
#define KOR_TM_FREE_LOW_MASK        (0x7FFu << 0)
#define KOR_TM_FREE_LOW_RESET       1024u

/* Interrupts: status bits are cleared by writing 1 */
#define KOR_TM_INT_STATUS           0x038u
#define KOR_TM_INT_STATUS_RESET     0u
#define KOR_TM_INT_ENABLE           0x03Cu
#define KOR_TM_INT_ENABLE_RESET     0u
#define KOR_TM_INT_CUT              (1u << 0)
#define KOR_TM_INT_EXHAUST          (1u << 1)
#define KOR_TM_INT_DROP             (1u << 2)
#define KOR_TM_INT_FLUSH_DONE0      (1u << 3)
#define KOR_TM_INT_FLUSH_DONE1      (1u << 4)
#define KOR_TM_INT_FLUSH_DONE(p)    (1u << (3u + (p)))
#define KOR_TM_INT_ALL              0x0000001Fu

/* Bit g: XOFF state of PG g */
#define KOR_TM_PAUSE_STATUS         0x040u
#define KOR_TM_PAUSE_STATUS_PG(g)   (1u << (g))
#define KOR_TM_PAUSE_STATUS_RESET   0u

/* Global counters: 32-bit, saturating, cleared by a write of any data */
#define KOR_TM_CUT_CELLS            0x044u
#define KOR_TM_CUT_CELLS_RESET      0u
#define KOR_TM_FLUSHED_CELLS        0x048u
#define KOR_TM_FLUSHED_CELLS_RESET  0u
#define KOR_TM_EXHAUST_EVENTS       0x04Cu
#define KOR_TM_EXHAUST_EVENTS_RESET 0u
#define KOR_TM_DROPPED_CELLS        0x050u
#define KOR_TM_DROPPED_CELLS_RESET  0u

/* Alpha code a stands for 2^(a - 4), from 1/16 (0) to 8 (7) */
#define KOR_TM_ALPHA_ONE            4u

/* PG blocks: PG g has 16 words at KOR_TM_PG(g), the offsets below added */
#define KOR_TM_PG_BASE              0x400u
#define KOR_TM_PG_STRIDE            0x40u
#define KOR_TM_PG(g)                (0x400u + 0x40u * (g))

#define KOR_TM_PG_CFG               0x00u
#define KOR_TM_PG_CFG_LOSSLESS      (1u << 0)
#define KOR_TM_PG_CFG_ALPHA_SHIFT   4
#define KOR_TM_PG_CFG_ALPHA_MASK    (0x7u << 4)
#define KOR_TM_PG_CFG_RESET         0x00000040u

#define KOR_TM_PG_MIN               0x04u
#define KOR_TM_PG_MIN_MASK          (0x7FFu << 0)
#define KOR_TM_PG_MIN_RESET         8u

#define KOR_TM_PG_HEADROOM          0x08u
#define KOR_TM_PG_HEADROOM_MASK     (0x7FFu << 0)
#define KOR_TM_PG_HEADROOM_RESET(pause_response) KOR_TM_HEADROOM_UNITS(pause_response)

#define KOR_TM_PG_HYST              0x0Cu
#define KOR_TM_PG_HYST_MASK         (0x7FFu << 0)
#define KOR_TM_PG_HYST_RESET        8u

#define KOR_TM_PG_USE               0x10u
#define KOR_TM_PG_USE_USED_SHIFT    0
#define KOR_TM_PG_USE_USED_MASK     (0x7FFu << 0)
#define KOR_TM_PG_USE_HEADROOM_SHIFT 16
#define KOR_TM_PG_USE_HEADROOM_MASK (0x7FFu << 16)
#define KOR_TM_PG_USE_RESET         0u

#define KOR_TM_PG_WATERMARK         0x14u
#define KOR_TM_PG_WATERMARK_MASK    (0x7FFu << 0)
#define KOR_TM_PG_WATERMARK_RESET   0u

/* Read a byte counter low word first: that read loads the high word's shadow */
#define KOR_TM_PG_CELLS             0x18u
#define KOR_TM_PG_CELLS_RESET       0u
#define KOR_TM_PG_BYTES_LO          0x1Cu
#define KOR_TM_PG_BYTES_LO_MASK     (0xFFFFFFFFu << 0)
#define KOR_TM_PG_BYTES_LO_RESET    0u
#define KOR_TM_PG_BYTES_HI          0x20u
#define KOR_TM_PG_BYTES_HI_MASK     (0xFFFFu << 0)
#define KOR_TM_PG_BYTES_HI_RESET    0u
#define KOR_TM_PG_DROPPED           0x24u
#define KOR_TM_PG_DROPPED_RESET     0u
#define KOR_TM_PG_CUT               0x28u
#define KOR_TM_PG_CUT_RESET         0u
#define KOR_TM_PG_XOFF              0x2Cu
#define KOR_TM_PG_XOFF_RESET        0u
#define KOR_TM_PG_PAUSED            0x30u
#define KOR_TM_PG_PAUSED_RESET      0u

/* Queue blocks: queue q has 16 words at KOR_TM_Q(q), the offsets below added */
#define KOR_TM_Q_BASE               0x800u
#define KOR_TM_Q_STRIDE             0x40u
#define KOR_TM_Q(q)                 (0x800u + 0x40u * (q))

#define KOR_TM_Q_CFG                0x00u
#define KOR_TM_Q_CFG_STRICT         (1u << 0)
#define KOR_TM_Q_CFG_ALPHA_SHIFT    4
#define KOR_TM_Q_CFG_ALPHA_MASK     (0x7u << 4)
#define KOR_TM_Q_CFG_WEIGHT_SHIFT   8
#define KOR_TM_Q_CFG_WEIGHT_MASK    (0xFFu << 8)
#define KOR_TM_Q_CFG_RESET          0x00000140u

#define KOR_TM_Q_MIN                0x04u
#define KOR_TM_Q_MIN_MASK           (0x7FFu << 0)
#define KOR_TM_Q_MIN_RESET          0u

#define KOR_TM_Q_USE                0x08u
#define KOR_TM_Q_USE_USED_SHIFT     0
#define KOR_TM_Q_USE_USED_MASK      (0x7FFu << 0)
#define KOR_TM_Q_USE_CELLS_SHIFT    16
#define KOR_TM_Q_USE_CELLS_MASK     (0x7FFu << 16)
#define KOR_TM_Q_USE_RESET          0u

#define KOR_TM_Q_WATERMARK          0x0Cu
#define KOR_TM_Q_WATERMARK_MASK     (0x7FFu << 0)
#define KOR_TM_Q_WATERMARK_RESET    0u

#define KOR_TM_Q_CELLS              0x10u
#define KOR_TM_Q_CELLS_RESET        0u
#define KOR_TM_Q_BYTES_LO           0x14u
#define KOR_TM_Q_BYTES_LO_MASK      (0xFFFFFFFFu << 0)
#define KOR_TM_Q_BYTES_LO_RESET     0u
#define KOR_TM_Q_BYTES_HI           0x18u
#define KOR_TM_Q_BYTES_HI_MASK      (0xFFFFu << 0)
#define KOR_TM_Q_BYTES_HI_RESET     0u
#define KOR_TM_Q_DROPPED            0x1Cu
#define KOR_TM_Q_DROPPED_RESET      0u
#define KOR_TM_Q_CUT                0x20u
#define KOR_TM_Q_CUT_RESET          0u
#define KOR_TM_Q_FLUSHED            0x24u
#define KOR_TM_Q_FLUSHED_RESET      0u
#define KOR_TM_Q_SENT               0x28u
#define KOR_TM_Q_SENT_RESET         0u
#define KOR_TM_Q_SENT_BYTES_LO      0x2Cu
#define KOR_TM_Q_SENT_BYTES_LO_MASK (0xFFFFFFFFu << 0)
#define KOR_TM_Q_SENT_BYTES_LO_RESET 0u
#define KOR_TM_Q_SENT_BYTES_HI      0x30u
#define KOR_TM_Q_SENT_BYTES_HI_MASK (0xFFFFu << 0)
#define KOR_TM_Q_SENT_BYTES_HI_RESET 0u

#endif /* KOR_TM_REGS_H */
