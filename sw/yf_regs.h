/* Register, command and record layout of the Yaffle-GNSS tracking block. */
#ifndef YF_REGS_H
#define YF_REGS_H

/* UNIT WINDOWS, address bits [15:12] */
#define YF_WIN_SHIFT 12u
#define YF_WIN_HOST 0x0000u
#define YF_WIN_TIMEBASE 0x1000u
#define YF_WIN_COND_L1 0x2000u
#define YF_WIN_COND_L5 0x3000u
#define YF_WIN_CORR 0x4000u
#define YF_WIN_INTEG 0x5000u
#define YF_WIN_SCHED 0x6000u
#define YF_WIN_LOOP 0x7000u
#define YF_WIN_COMPOSER 0x8000u
#define YF_WIN_CONTEXT 0x9000u
#define YF_WIN_KALMAN 0xa000u
#define YF_WIN_ACQ 0xb000u
#define YF_WIN_OFFSET_MASK 0x0fffu

/* HOST REGISTERS */
#define YF_ID 0x000u
#define YF_BUILD 0x004u
#define YF_CTRL 0x008u
#define YF_IRQ_STATUS 0x010u
#define YF_IRQ_ENABLE 0x014u
#define YF_CMD_BASE_LO 0x040u
#define YF_CMD_BASE_HI 0x044u
#define YF_CMD_SIZE 0x048u
#define YF_CMD_CTRL 0x04cu
#define YF_CMD_TAIL 0x050u
#define YF_CMD_HEAD 0x054u

#define YF_ID_VALUE 0x59460001u

#define YF_BUILD_NUM_LANES_SHIFT 0u
#define YF_BUILD_NUM_LANES_MASK 0x000000ffu
#define YF_BUILD_MAX_M_SHIFT 8u
#define YF_BUILD_MAX_M_MASK 0x00000f00u
#define YF_BUILD_ACC_WIDTH_SHIFT 12u
#define YF_BUILD_ACC_WIDTH_MASK 0x0003f000u

#define YF_CTRL_L1_ENABLE 0x1u
#define YF_CTRL_L5_ENABLE 0x2u

/* IRQ_STATUS and IRQ_ENABLE */
#define YF_IRQ_COAL_SHIFT 0u
#define YF_IRQ_COAL_MASK 0x0000001fu
#define YF_IRQ_COAL(k) (1u << (k))
#define YF_IRQ_WERR_SHIFT 8u
#define YF_IRQ_WERR_MASK 0x00001f00u
#define YF_IRQ_WERR(k) (1u << (8u + (k)))
#define YF_IRQ_CMD_READ_ERROR (1u << 16)
#define YF_IRQ_L1_OVERFLOW (1u << 17)
#define YF_IRQ_L5_OVERFLOW (1u << 18)

#define YF_CMD_SIZE_MASK 0x1fu /* log2 of the ring size in commands, 1 to 16 */
#define YF_CMD_CTRL_ENABLE 0x001u
#define YF_CMD_CTRL_RESUME 0x002u
#define YF_CMD_CTRL_HALTED 0x100u
#define YF_CMD_INDEX_MASK 0xffffu

/* RECORD RINGS, one block of registers per class k */
#define YF_RING(k) (0x100u + 0x40u * (k))
#define YF_RING_BASE_LO(k) (YF_RING(k) + 0x00u)
#define YF_RING_BASE_HI(k) (YF_RING(k) + 0x04u)
#define YF_RING_SIZE(k) (YF_RING(k) + 0x08u)
#define YF_RING_CTRL(k) (YF_RING(k) + 0x0cu)
#define YF_RING_WR(k) (YF_RING(k) + 0x10u)
#define YF_RING_RD(k) (YF_RING(k) + 0x14u)
#define YF_RING_OVERFLOW(k) (YF_RING(k) + 0x18u)
#define YF_RING_COAL_COUNT(k) (YF_RING(k) + 0x1cu)
#define YF_RING_COAL_TIMER(k) (YF_RING(k) + 0x20u)
#define YF_RING_CREDIT(k) (YF_RING(k) + 0x24u)

#define YF_RING_SIZE_MASK 0x1fu /* log2 of the ring size in bytes, 12 to 24 */
#define YF_RING_SIZE_MIN 12u
#define YF_RING_SIZE_MAX 24u
#define YF_RING_CTRL_ENABLE 0x001u
#define YF_RING_CTRL_WRITE_ERROR 0x100u
#define YF_RING_COAL_COUNT_MASK 0xffffu
#define YF_RING_CREDIT_MASK 0xfu

/* CONDITIONING REGISTERS (windows 0x2000 and 0x3000) */
#define YF_COND_BLANK_CTRL 0x000u
#define YF_COND_DC_CTRL 0x004u
#define YF_COND_REQ_CTRL 0x008u
#define YF_COND_STAT_CTRL 0x00cu
#define YF_COND_STATUS 0x010u
#define YF_COND_OVERFLOW_COUNT 0x014u
#define YF_COND_BLANK_COUNT 0x018u
#define YF_COND_STAT_POWER 0x020u
#define YF_COND_STAT_FULL_SCALE 0x024u
#define YF_COND_STAT_WINDOWS 0x028u
#define YF_COND_DC_I 0x030u
#define YF_COND_DC_Q 0x034u
#define YF_COND_FIFO_LEVEL 0x038u

#define YF_COND_BLANK_THRESHOLD_MASK 0x0000000fu /* 0 disables blanking */
#define YF_COND_BLANK_HOLD_SHIFT 16u
#define YF_COND_BLANK_HOLD_MASK 0xffff0000u
#define YF_COND_DC_SHIFT_MASK 0xfu /* 0 disables DC removal, 13 to 15 act as 12 */
#define YF_COND_REQ_SHIFT_MASK 0xfu
#define YF_COND_REQ_CTRL_RESET 12u
#define YF_COND_STAT_SIZE_MASK 0x1fu /* log2 of the window in samples, 25 to 31 act as 24 */
#define YF_COND_STAT_CTRL_RESET 16u
#define YF_COND_STATUS_OVERFLOW 0x1u
#define YF_COND_FIFO_LEVEL_MASK 0xfu

/* CONDITIONING NOTCH FILTERS, offsets in YF_WIN_COND_L1 and YF_WIN_COND_L5, notch n of 1 and 2 */
#define YF_NOTCH_CTRL(n) (0x040u + 0x10u * ((n) - 1u))
#define YF_NOTCH_FREQ(n) (0x044u + 0x10u * ((n) - 1u))
#define YF_NOTCH_THRESHOLD(n) (0x048u + 0x10u * ((n) - 1u))
#define YF_NOTCH_POWER(n) (0x04cu + 0x10u * ((n) - 1u))
#define YF_NOTCH_STATUS 0x060u

#define YF_NOTCH_CTRL_ENABLE 0x1u
#define YF_NOTCH_CTRL_RADIUS_SHIFT 8u /* pole radius 1 - 2^-p */
#define YF_NOTCH_CTRL_RADIUS_MASK 0x00000f00u
#define YF_NOTCH_CTRL_STEP_SHIFT 16u /* frequency step 2^u in 2^-32 cycle */
#define YF_NOTCH_CTRL_STEP_MASK 0x001f0000u
#define YF_NOTCH_STATUS_DETECT(n) (1u << ((n) - 1u))

/* COMMANDS */
#define YF_CMD_BYTES 32u
#define YF_CMD_WORDS 8u

#define YF_CMD_OPCODE_SHIFT 0u
#define YF_CMD_OPCODE_MASK 0x000000ffu
#define YF_CMD_CHANNEL_SHIFT 8u
#define YF_CMD_CHANNEL_MASK 0x0000ff00u /* bit 15 must be 0 */
#define YF_CMD_ARG_SHIFT 16u
#define YF_CMD_ARG_MASK 0xffff0000u
#define YF_CMD_HEADER(op, ch, arg) \
  (((unsigned)(op) & 0xffu) | (((unsigned)(ch) & 0xffu) << 8) | (((unsigned)(arg) & 0xffffu) << 16))

#define YF_OP_NOP 0x00u
#define YF_OP_CFG_WRITE 0x01u
#define YF_OP_COMMIT 0x02u
#define YF_OP_HANDOVER 0x03u
#define YF_OP_AIDING 0x04u
#define YF_OP_ACQ_START 0x05u
#define YF_OP_CODE_LOAD 0x06u
#define YF_OP_LATCH 0x07u
#define YF_OP_RESTART 0x08u

/* CFG_WRITE: argument [2:0] word count, word 1 [15:0] first address, words 2 to 7 data */
#define YF_CFG_COUNT_MASK 0x7u
#define YF_CFG_COUNT_MAX 6u
#define YF_PRM_ADDR(unit, word) ((((unsigned)(unit) & 0xffu) << 8) | ((unsigned)(word) & 0xffu))
#define YF_PRM_UNIT_LANE 0u
#define YF_PRM_UNIT_INTEG 1u
#define YF_PRM_UNIT_LOOP 2u
#define YF_PRM_UNIT_COMPOSER 3u
#define YF_PRM_UNIT_FILTER 4u

/* COMMIT: argument flags, words 2 and 3 not-before time */
#define YF_COMMIT_ENABLE 0x01u
#define YF_COMMIT_RELOAD_NCO 0x02u
#define YF_COMMIT_RELOAD_LOOP 0x04u
#define YF_COMMIT_RELOAD_FILTER 0x08u
#define YF_COMMIT_TIMED 0x10u

/* HANDOVER: word 1 [6:0] target, words 2 and 3 not-before, word 4 code offset */
#define YF_HANDOVER_TARGET_MASK 0x7fu
#define YF_HANDOVER_4MS 0x100u /* word 1, E1 source, K = 4 */
#define YF_HANDOVER_OFFSET_MASK 0x7fffu /* word 4, 2^-16 chip, bit 15 is rejected */
#define YF_HANDOVER_TRANSFERRED 0u /* EV_HANDOVER argument */
#define YF_HANDOVER_DISARMED 1u
#define YF_HANDOVER_REFUSED_RANGE 2u /* source code rate above 2^32/60 */
#define YF_HANDOVER_RATE_MAX 71582788u

/* CORRELATOR ARRAY REGISTERS (window 0x4000) */
#define YF_CORR_CHANNEL_SELECT 0x000u
#define YF_CORR_LATE_COUNT 0x004u
#define YF_CORR_DROP_COUNT 0x008u
#define YF_CORR_QUEUE_LEVEL 0x00cu
#define YF_CORR_QUEUE_HIGH_WATER 0x010u
#define YF_CORR_LANE_STATUS(n) (0x100u + 4u * (n))

#define YF_CORR_CHANNEL_SELECT_MASK 0x7fu
#define YF_CORR_COUNT_MASK 0xffffu /* LATE_COUNT and DROP_COUNT */
#define YF_CORR_QUEUE_MASK 0x1fu /* QUEUE_LEVEL and QUEUE_HIGH_WATER */
#define YF_CORR_LANE_RUNNING_MASK 0x000000ffu /* one bit per slot */
#define YF_CORR_LANE_GEN_SHIFT 8u
#define YF_CORR_LANE_GEN_MASK 0x0000ff00u
#define YF_CORR_LANES_MAX 16u

/* CORRELATOR ARRAY HAND-OVER REGISTERS (window 0x4000) */
#define YF_CORR_HO_RATIO 0x020u
#define YF_CORR_HO_IF_SOURCE 0x024u
#define YF_CORR_HO_IF_TARGET 0x028u
#define YF_CORR_HO_STATUS 0x02cu
#define YF_CORR_HO_TRANSFERS 0x030u
#define YF_CORR_HO_DISARMS 0x034u
#define YF_CORR_HO_REJECT_RANGE 0x038u
#define YF_CORR_HO_REJECT_SOURCE 0x03cu
#define YF_CORR_HO_REJECT_TARGET 0x040u

#define YF_CORR_HO_RATIO_RESET 0xbf2b3885u /* round(115/154 * 2^32) */
#define YF_CORR_HO_STATUS_ARMED 0x1u
#define YF_CORR_HO_STATUS_SOURCE_SHIFT 8u
#define YF_CORR_HO_STATUS_SOURCE_MASK 0x00007f00u
#define YF_CORR_HO_STATUS_TARGET_SHIFT 16u
#define YF_CORR_HO_STATUS_TARGET_MASK 0x007f0000u

/* ACQ_START word 1 */
#define YF_ACQ_CODE_NUM_MASK 0x03fu
#define YF_ACQ_CODE_MEMORY 0x040u
#define YF_ACQ_CODE_4MS 0x080u
#define YF_ACQ_QUARTER_SHIFT 8u
#define YF_ACQ_QUARTER_MASK 0x300u

/* AIDING: word 1 range rate (2^-10 m/s), word 2 range acceleration (2^-16 m/s^2), words 4 and 5 stamp */
#define YF_AID_ENTRIES 4u
#define YF_AID_LEAD 64u

/* CODE_LOAD: word 1 first word, word 2 count, words 4 and 5 host address */
#define YF_CODE_FIRST_MASK 0x7fffu
#define YF_CODE_WORDS 20480u
#define YF_CODE_ADDR_ALIGN 16u

/* LATCH: argument [0] enable, words 2 and 3 first time, word 4 period */
#define YF_LATCH_ENABLE 0x1u

/* TIMEBASE REGISTERS (window 0x1000) */
#define YF_TB_TIME_LO 0x000u /* a read latches TIME_HI and TIME_PHASE */
#define YF_TB_TIME_HI 0x004u
#define YF_TB_TIME_PHASE 0x008u
#define YF_TB_PPS_CTRL 0x010u
#define YF_TB_PPS_CMP_LO 0x014u
#define YF_TB_PPS_CMP_HI 0x018u /* a write commits both words */
#define YF_TB_PPS_WIDTH 0x01cu
#define YF_TB_PPS_PERIOD 0x020u
#define YF_TB_MARK_CTRL 0x030u
#define YF_TB_MARK_COUNT 0x034u
#define YF_TB_MARK_MISSED 0x038u

#define YF_TB_TIME_PHASE_MASK 0x7u
#define YF_TB_PPS_CTRL_ENABLE 0x1u
#define YF_TB_PPS_WIDTH_RESET 7500000u
#define YF_TB_PPS_PERIOD_RESET 75000000u
#define YF_TB_MARK_CTRL_ENABLE 0x1u

/* TIMEBASE LATCH REGISTERS (window 0x1000) */
#define YF_TB_LATCH_CTRL 0x040u
#define YF_TB_LATCH_NOW 0x044u
#define YF_TB_LATCH_COUNT 0x048u
#define YF_TB_LATCH_OVERRUN 0x04cu
#define YF_TB_LATCH_TIME_LO 0x050u
#define YF_TB_LATCH_TIME_HI 0x054u

#define YF_LATCH_CTRL_PPS 0x001u
#define YF_LATCH_CTRL_MARK 0x002u
#define YF_LATCH_CTRL_ARMED 0x100u
#define YF_LATCH_CTRL_BUSY 0x200u

/* FILTER PARAMETERS (unit 4), binary32 from TS on */
#define YF_FILTER_CTRL 0x00u
#define YF_FILTER_SHAPE 0x01u
#define YF_FILTER_ISO_COUNT 0x02u
#define YF_FILTER_DATA 0x03u
#define YF_FILTER_TS 0x04u
#define YF_FILTER_CAR_FREQ 0x05u
#define YF_FILTER_BETA 0x06u
#define YF_FILTER_H0 0x07u
#define YF_FILTER_HM2 0x08u
#define YF_FILTER_Q_RATE 0x09u
#define YF_FILTER_Q_AMP 0x0au
#define YF_FILTER_Q_CODE 0x0bu
#define YF_FILTER_R20 0x0cu
#define YF_FILTER_GATE 0x0du
#define YF_FILTER_E_OFFSET 0x0eu
#define YF_FILTER_L_OFFSET 0x0fu
#define YF_FILTER_A_INIT 0x10u
#define YF_FILTER_P0_A 0x11u
#define YF_FILTER_P0_CODE 0x12u
#define YF_FILTER_P0_PHASE 0x13u
#define YF_FILTER_P0_FREQ 0x14u
#define YF_FILTER_P0_RATE 0x15u

#define YF_FILTER_WORDS 22u /* 0x16 to 0x1f are reserved */
#define YF_FILTER_CTRL_KALMAN 0x1u
#define YF_FILTER_SHAPE_BPSK 0u
#define YF_FILTER_SHAPE_BOC11 1u
#define YF_FILTER_ISO_COUNT_MAX 255u

/* COMPOSER PARAMETERS (unit 3) */
#define YF_COMP_CTRL 0x00u
#define YF_COMP_CAR_IF 0x01u
#define YF_COMP_CODE_NOM 0x02u
#define YF_COMP_RATIO 0x03u
#define YF_COMP_CAR_MIN 0x04u
#define YF_COMP_CAR_MAX 0x05u
#define YF_COMP_CODE_MIN 0x06u
#define YF_COMP_CODE_MAX 0x07u
#define YF_COMP_CAR_RATE 0x08u
#define YF_COMP_AID_SCALE 0x09u
#define YF_COMP_AID_ACC_SCALE 0x0au
#define YF_COMP_PERIOD 0x0bu

#define YF_COMP_CTRL_CARRIER_AIDED 0x1u

/* COMPOSER REGISTERS (window 0x8000) */
#define YF_COMP_ITEMS 0x000u
#define YF_COMP_RECORDS 0x004u
#define YF_COMP_SATURATED 0x008u
#define YF_COMP_REC_WAIT 0x00cu
#define YF_COMP_AID_TAKEN 0x010u
#define YF_COMP_AID_LATE 0x014u
#define YF_COMP_AID_RECOMPOSED 0x018u
#define YF_COMP_AID_ORDER 0x01cu
#define YF_COMP_AID_FULL 0x020u
#define YF_COMP_AID_NOT_RUNNING 0x024u

/* CONTEXT STORE REGISTERS (window 0x9000) */
#define YF_CTX_COMMITS 0x000u
#define YF_CTX_CFG_WRITES 0x004u
#define YF_CTX_REJECT_BUSY 0x008u
#define YF_CTX_REJECT_PARAM 0x00cu
#define YF_CTX_EVENTS 0x010u
#define YF_CTX_REJECT_INCOMPLETE 0x014u
#define YF_CTX_REJECT_SHORT_CODE 0x018u
#define YF_CTX_REJECT_MODE 0x01cu
#define YF_CTX_REJECT_NONFINITE 0x020u
#define YF_CTX_STATUS(c) (0x400u + 4u * (c))

#define YF_CTX_STATUS_RUNNING 0x001u
#define YF_CTX_STATUS_GEN 0x002u
#define YF_CTX_STATUS_BUSY 0x004u
#define YF_CTX_STATUS_PENDING_SHIFT 3u /* 0 none, 1 start, 2 reconfiguration, 3 stop */
#define YF_CTX_STATUS_PENDING_MASK 0x018u
#define YF_CTX_STATUS_RELOAD_LOOP 0x020u
#define YF_CTX_STATUS_RELOAD_FILTER 0x040u
#define YF_CTX_STATUS_DATA(b) (0x080u << (b))
#define YF_CTX_STATUS_MULTI_BLOCK(b) (0x200u << (b))
#define YF_CTX_SHORT_CODE_MIN 8u /* chips, either bank of a running channel */
#define YF_CTX_MEMORY_FLIP_MIN 22u /* chips, active bank before a flip to a memory code */

/* KALMAN ENGINE REGISTERS (window 0xa000) */
#define YF_KF_UPDATES 0x000u
#define YF_KF_FAILS 0x004u
#define YF_KF_ISOLATIONS 0x008u
#define YF_KF_DIAG_CHANNEL 0x00cu
#define YF_KF_DIAG_A 0x010u
#define YF_KF_DIAG_CODE 0x014u
#define YF_KF_DIAG_PHASE 0x018u
#define YF_KF_DIAG_FREQ 0x01cu
#define YF_KF_DIAG_RATE 0x020u
#define YF_KF_FP_FLAGS 0x024u
#define YF_KF_MAX_LATENCY 0x028u

#define YF_KF_DIAG_CHANNEL_MASK 0x7fu
#define YF_KF_FP_INVALID 0x1u
#define YF_KF_FP_DIV_ZERO 0x2u
#define YF_KF_FP_OVERFLOW 0x4u
#define YF_KF_FP_UNDERFLOW 0x8u

/* EXTENDED INTEGRATION REGISTERS (window 0x5000) */
#define YF_INTEG_DUMPS 0x000u
#define YF_INTEG_UPDATES 0x004u
#define YF_INTEG_RAW_RECORDS 0x008u
#define YF_INTEG_SUM_SAT 0x00cu
#define YF_INTEG_DUMP_WAITS 0x010u
#define YF_INTEG_RECORD_WAITS 0x014u

/* SCHEDULER REGISTERS (window 0x6000) */
#define YF_SCHED_LATE 0x000u
#define YF_SCHED_MERGED 0x004u
#define YF_SCHED_MAX_LATENCY 0x008u
#define YF_SCHED_OCCUPANCY 0x00cu

#define YF_SCHED_HELD_MASK 0x000000ffu /* items held or offered */
#define YF_SCHED_FLIGHT_SHIFT 8u
#define YF_SCHED_FLIGHT_MASK 0x0000ff00u

/* LOOP UNIT REGISTERS (window 0x7000) */
#define YF_LOOP_EVENTS 0x000u
#define YF_LOOP_REQUESTS 0x004u
#define YF_LOOP_LOCK_EVENTS 0x008u
#define YF_LOOP_FALSE_LOCKS 0x00cu
#define YF_LOOP_RELOADS 0x010u

#define YF_LOOP_EVENTS_LOCK 0x1u /* reset value 1 */

/* ACQUISITION REGISTERS (window 0xb000) */
#define YF_ACQ_STATUS 0x000u
#define YF_ACQ_SEARCHES 0x004u
#define YF_ACQ_SEARCH_CYCLES 0x008u
#define YF_ACQ_TOTAL_CYCLES 0x00cu
#define YF_ACQ_SCALE 0x010u
#define YF_ACQ_CTRL 0x014u
#define YF_ACQ_G1_CTRL 0x020u
#define YF_ACQ_G1_STATE 0x024u
#define YF_ACQ_G2_CTRL 0x028u
#define YF_ACQ_G2_STATE 0x02cu
#define YF_ACQ_CAPTURE_INDEX 0x030u
#define YF_ACQ_CAPTURE_DATA 0x034u

#define YF_ACQ_CTRL_ABORT 0x1u
#define YF_ACQ_CAPTURE_INDEX_MASK 0x3fffu
#define YF_ACQ_STATUS_BUSY 0x1u
#define YF_ACQ_STATUS_PHASE_SHIFT 1u
#define YF_ACQ_STATUS_PHASE_MASK 0x6u
#define YF_ACQ_SCALE_RESET 0x070b0002u
#define YF_ACQ_SCALE_CAPTURE_MASK 0x00000007u
#define YF_ACQ_SCALE_SPECTRUM_SHIFT 8u
#define YF_ACQ_SCALE_SPECTRUM_MASK 0x00000f00u
#define YF_ACQ_SCALE_PRODUCT_SHIFT 16u
#define YF_ACQ_SCALE_PRODUCT_MASK 0x001f0000u
#define YF_ACQ_SCALE_CORR_SHIFT 24u
#define YF_ACQ_SCALE_CORR_MASK 0x0f000000u
#define YF_ACQ_CAPTURE_WORDS 10240u

/* ACQ_START words 2 to 5 limits, acquisition record flags */
#define YF_ACQ_BIN_MIN_HZ (-2048000)
#define YF_ACQ_BIN_MAX_HZ 2047999
#define YF_ACQ_STEP_MAX_HZ 65535u
#define YF_ACQ_BINS_MAX 255u
#define YF_ACQ_BLOCKS_MAX 10u
#define YF_ACQ_REC_4MS 0x00010000u
#define YF_ACQ_REC_CAPTURE_SAT 0x00020000u
#define YF_ACQ_REC_RQ_SAT 0x00040000u
#define YF_ACQ_REC_SUM_SAT 0x00080000u

/* LANE PARAMETERS (unit 0) */
#define YF_LANE_CODE 0x00u
#define YF_LANE_G1_CTRL 0x01u
#define YF_LANE_G1_STATE 0x02u
#define YF_LANE_G2_CTRL 0x03u
#define YF_LANE_G2_STATE 0x04u
#define YF_LANE_TAPS_A 0x05u
#define YF_LANE_TAPS_B 0x06u
#define YF_LANE_FRAME 0x07u
#define YF_LANE_CAR_FREQ 0x08u
#define YF_LANE_CAR_RATE 0x09u
#define YF_LANE_CODE_RATE 0x0au
#define YF_LANE_CODE_FRAC 0x0bu
#define YF_LANE_CAR_PHASE 0x0cu

#define YF_LANE_WORDS 13u
#define YF_CODE_LEN_MASK 0x00003fffu
#define YF_CODE_NUM_SHIFT 14u
#define YF_CODE_NUM_MASK 0x000fc000u
#define YF_CODE_SRC_MEMORY 0x00100000u
#define YF_CODE_BOC 0x00200000u
#define YF_CODE_BAND_L5 0x00400000u
#define YF_GEN_MASK_MASK 0x00003fffu
#define YF_GEN_LEN_SHIFT 14u
#define YF_GEN_LEN_MASK 0x0003c000u
#define YF_GEN_INIT_MASK 0x00003fffu
#define YF_GEN_RELOAD_SHIFT 14u
#define YF_GEN_RELOAD_MASK 0x0fffc000u
#define YF_TAP_VE_SHIFT 0u
#define YF_TAP_E_SHIFT 10u
#define YF_TAP_P_SHIFT 20u
#define YF_TAP_L_SHIFT 0u
#define YF_TAP_VL_SHIFT 10u
#define YF_TAP_MASK 0x3ffu
#define YF_FRAME_N_SHIFT 0u
#define YF_FRAME_N_MASK 0x0000001fu
#define YF_FRAME_M_SHIFT 5u
#define YF_FRAME_M_MASK 0x000000e0u
#define YF_FRAME_SEC_LEN_SHIFT 8u
#define YF_FRAME_SEC_LEN_MASK 0x00007f00u
#define YF_FRAME_PERIOD0_SHIFT 15u
#define YF_FRAME_PERIOD0_MASK 0x000f8000u
#define YF_FRAME_BLOCK0_SHIFT 20u
#define YF_FRAME_BLOCK0_MASK 0x00700000u
#define YF_FRAME_SEC0_SHIFT 23u
#define YF_FRAME_SEC0_MASK 0x3f800000u

/* EXTENDED INTEGRATION PARAMETERS (unit 1) */
#define YF_INTEG_CTRL 0x00u
#define YF_INTEG_SEC_CODE_0 0x01u
#define YF_INTEG_SEC_CODE_1 0x02u
#define YF_INTEG_SEC_CODE_2 0x03u
#define YF_INTEG_SEC_CODE_3 0x04u

#define YF_INTEG_WORDS 5u
#define YF_INTEG_CTRL_DATA 0x1u
#define YF_INTEG_CTRL_RAW_DUMP 0x2u
#define YF_INTEG_SEC_CODE_3_MASK 0xfu /* chips 96 to 99 */

/* LOOP PARAMETERS (unit 2) */
#define YF_LOOP_CTRL 0x00u
#define YF_LOOP_C1P 0x01u
#define YF_LOOP_C1F 0x02u
#define YF_LOOP_C2P 0x03u
#define YF_LOOP_C2F 0x04u
#define YF_LOOP_C3P 0x05u
#define YF_LOOP_C1C 0x06u
#define YF_LOOP_C2C 0x07u
#define YF_LOOP_CAR_INIT 0x08u
#define YF_LOOP_CODE_INIT 0x09u
#define YF_LOOP_SCALE 0x0au
#define YF_LOOP_FALSE_CFG 0x0bu
#define YF_LOOP_FALSE_STEP 0x0cu
#define YF_LOOP_PLL_LOCK 0x0du
#define YF_LOOP_FLL_LOCK 0x0eu
#define YF_LOOP_CN0_CFG 0x0fu

#define YF_LOOP_WORDS 16u
#define YF_LOOP_CTRL_COSTAS 0x0001u
#define YF_LOOP_CTRL_PLL 0x0002u
#define YF_LOOP_CTRL_FLL 0x0004u
#define YF_LOOP_CTRL_DLL 0x0008u
#define YF_LOOP_CTRL_CLOSURE 0x0010u
#define YF_LOOP_CTRL_STATE_SHIFT 5u /* 0 FLL, 1 FLL-assisted PLL, 2 PLL, 3 acts as 2 */
#define YF_LOOP_CTRL_STATE_MASK 0x0060u
#define YF_LOOP_CTRL_FALSE_LOCK 0x0080u
#define YF_LOOP_CTRL_LM_SHIFT_SHIFT 8u
#define YF_LOOP_CTRL_LM_SHIFT_MASK 0x0f00u
#define YF_LOOP_CTRL_PW_SHIFT_SHIFT 12u
#define YF_LOOP_CTRL_PW_SHIFT_MASK 0xf000u
#define YF_LOOP_FLL_GAIN_MASK 0x0000ffffu /* SCALE */
#define YF_LOOP_EML_GAIN_SHIFT 16u
#define YF_LOOP_EML_GAIN_MASK 0xffff0000u
#define YF_LOOP_TWO_T_MASK 0x0000ffffu /* FALSE_CFG, 0 turns the check off */
#define YF_LOOP_FALSE_TOL_SHIFT 16u
#define YF_LOOP_FALSE_TOL_MASK 0xffff0000u
#define YF_LOOP_THR_MASK 0x0000ffffu /* PLL_LOCK and FLL_LOCK */
#define YF_LOOP_LOCK_COUNT_SHIFT 16u
#define YF_LOOP_LOCK_COUNT_MASK 0x00ff0000u
#define YF_LOOP_LOSS_COUNT_SHIFT 24u
#define YF_LOOP_LOSS_COUNT_MASK 0xff000000u
#define YF_LOOP_CN0_OFFSET_MASK 0x0000ffffu

/* RECORDS */
#define YF_CLASS_TRACKING 0u
#define YF_CLASS_RAW_DUMP 1u
#define YF_CLASS_MEASUREMENT 2u
#define YF_CLASS_ACQUISITION 3u
#define YF_CLASS_EVENT 4u
#define YF_NUM_CLASSES 5u

#define YF_REC_BYTES_TRACKING 128u
#define YF_REC_BYTES_RAW_DUMP 64u
#define YF_REC_BYTES_MEASUREMENT 64u
#define YF_REC_BYTES_ACQUISITION 64u
#define YF_REC_BYTES_EVENT 32u

/* record header, word 0 */
#define YF_REC_CLASS_MASK 0x00000007u
#define YF_REC_CHANNEL_SHIFT 8u
#define YF_REC_CHANNEL_MASK 0x00007f00u
#define YF_REC_GEN 0x00008000u
#define YF_REC_FLAGS_SHIFT 16u
#define YF_REC_FLAGS_MASK 0xffff0000u

/* dump flags in header bits [24:16] */
#define YF_DUMP_START (1u << 16)
#define YF_DUMP_FLIP (1u << 17)
#define YF_DUMP_FINAL (1u << 18)
#define YF_DUMP_LATE (1u << 19)
#define YF_DUMP_DROPPED (1u << 20)
#define YF_DUMP_SAT (1u << 21)
#define YF_DUMP_SET_B (1u << 22)
#define YF_DUMP_BLOCK_END (1u << 23)
#define YF_DUMP_INTERVAL_END (1u << 24)
#define YF_TRK_SUM_SAT (1u << 25)
#define YF_TRK_SCHED_LATE (1u << 26)
#define YF_TRK_WORD_SAT (1u << 27)
#define YF_TRK_SCHED_MERGED (1u << 28)

/* word 1 of dump records */
#define YF_DUMP_SEQ_MASK 0x0000ffffu
#define YF_DUMP_PERIOD_SHIFT 16u
#define YF_DUMP_PERIOD_MASK 0x001f0000u
#define YF_DUMP_BLOCK_SHIFT 21u
#define YF_DUMP_BLOCK_MASK 0x00e00000u
#define YF_DUMP_SEC_SHIFT 24u
#define YF_DUMP_SEC_MASK 0x7f000000u

/* tracking record words that change in Kalman mode */
#define YF_TRK_CAR_CORR_WORD 21u /* filter frequency step in Kalman mode, 2^-48 cycle per sample */
#define YF_TRK_PHASE_STEP_WORD 25u
#define YF_TRK_FILTER_A_WORD 26u /* A, code, phase, frequency and rate in words 26 to 30, binary32 */
#define YF_TRK_FILTER_WORD 31u
#define YF_TRK_FILTER_FAIL_MASK 0x0000003fu /* E I in bit 0 to L Q in bit 5 */
#define YF_TRK_FILTER_ISOLATED 0x00000040u
#define YF_TRK_FILTER_KALMAN 0x00000080u
#define YF_TRK_FILTER_FAIL_RUN_SHIFT 8u
#define YF_TRK_FILTER_FAIL_RUN_MASK 0x0000ff00u

/* tracking record fields of the bit-transition search */
#define YF_TRK_COUNTS_WORD 9u
#define YF_TRK_NEGATED (1u << 31) /* sums negated by the sign rule */
#define YF_TRK_LOOP_WORD 19u
#define YF_TRK_HYPOTHESIS_SHIFT 4u
#define YF_TRK_HYPOTHESIS_MASK 0x000000f0u

/* receiver time words of every record */
#define YF_REC_TIME_LO_WORD 2u
#define YF_REC_TIME_HI_WORD 3u

/* measurement record */
#define YF_MEAS_CMD (1u << 16) /* trigger flags in the header */
#define YF_MEAS_NOW (1u << 17)
#define YF_MEAS_PPS (1u << 18)
#define YF_MEAS_MARK (1u << 19)
#define YF_MEAS_CHIP_WORD 1u
#define YF_MEAS_CHIP_MASK 0x00003fffu
#define YF_MEAS_CHIP_FRAC_WORD 4u
#define YF_MEAS_PHASE_LO_WORD 5u
#define YF_MEAS_PHASE_HI_WORD 6u
#define YF_MEAS_FREQ_WORD 7u
#define YF_MEAS_CN0_WORD 8u
#define YF_MEAS_CN0_MASK 0x0000ffffu

/* EVENT RECORDS */
#define YF_EV_CODE_SHIFT 16u
#define YF_EV_CODE_MASK 0x00ff0000u
#define YF_EV_ARG_MASK 0x0000ffffu /* word 1 */
#define YF_EV_DATA0_WORD 4u
#define YF_EV_DATA1_WORD 5u

#define YF_EV_CMD_REJECT 0x01u
#define YF_EV_COMMIT_DONE 0x02u
#define YF_EV_START_DONE 0x03u
#define YF_EV_STOP_DONE 0x04u
#define YF_EV_LOCK 0x05u
#define YF_EV_ISOLATED 0x06u /* argument is the failure count */
#define YF_EV_TIME_MARK 0x07u
#define YF_EV_CODE_LOADED 0x08u
#define YF_EV_HANDOVER 0x09u /* data 0 source, data 1 target */
#define YF_EV_ERROR 0x0au
#define YF_EV_ACQ_ABORTED 0x0bu /* argument search number, data 0 phase */

#define YF_EV_ERROR_L1_OVERFLOW 1u
#define YF_EV_ERROR_L5_OVERFLOW 2u

/* reject reasons, CMD_REJECT argument */
#define YF_REJ_OPCODE 0x01u
#define YF_REJ_CHANNEL 0x02u
#define YF_REJ_BUSY 0x03u
#define YF_REJ_PARAM 0x04u
#define YF_REJ_NOT_BUILT 0x05u
#define YF_REJ_RANGE 0x06u
#define YF_REJ_AID_ORDER 0x07u
#define YF_REJ_AID_FULL 0x08u
#define YF_REJ_HO_ARMED 0x09u
#define YF_REJ_HO_SOURCE 0x0au
#define YF_REJ_HO_TARGET 0x0bu
#define YF_REJ_NOT_RUNNING 0x0cu
#define YF_REJ_ACQ_BUSY 0x0du
#define YF_REJ_INCOMPLETE 0x0eu
#define YF_REJ_SHORT_CODE 0x0fu
#define YF_REJ_MODE 0x10u
#define YF_REJ_NONFINITE 0x11u

#endif
