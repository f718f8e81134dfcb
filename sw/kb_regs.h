#ifndef KB_REGS_H
#define KB_REGS_H

/* byte offsets on the 32-bit APB4 register bus */

/* global registers */
#define KB_REG_ID 0x000u
#define KB_REG_PARAM 0x004u
#define KB_REG_CTRL 0x008u
#define KB_REG_IRQ_STATUS 0x00Cu
#define KB_REG_IRQ_ENABLE 0x010u
#define KB_REG_ALARM 0x014u
#define KB_REG_INTERVAL 0x018u

/* carrier c, 0 to 3 */
#define KB_CARRIERS_MAX 4u
#define KB_CARRIER_BASE(c) (0x100u + 0x100u * (unsigned)(c))
#define KB_CARRIER_REG(c, offset) (KB_CARRIER_BASE(c) + (offset))

/* carrier registers, offsets within the carrier block */
#define KB_REG_RX_CFG 0x00u
#define KB_REG_TX_CFG 0x04u
#define KB_REG_WEIGHT 0x08u
#define KB_REG_BP_LIMIT 0x0Cu
#define KB_REG_PENDING 0x10u
#define KB_REG_STATUS 0x14u
#define KB_REG_RX_HEADER 0x18u
#define KB_REG_CORR_ONES 0x20u
#define KB_REG_CORR_ZEROS 0x24u
#define KB_REG_UNCORR 0x28u
#define KB_REG_NONZERO 0x2Cu
#define KB_REG_SLOTS_LO 0x30u
#define KB_REG_SLOTS_HI 0x34u
#define KB_REG_SLOTS_MIN 0x38u
#define KB_REG_BLOCKS 0x3Cu
#define KB_REG_PRIMING 0x40u
#define KB_REG_CLIENT_DROP 0x44u
#define KB_REG_TX_UNDERRUN 0x48u
#define KB_REG_TX_JUSTIFY 0x4Cu
#define KB_REG_LOCK_LOSS 0x50u

/* ID */
#define KB_ID_VALUE 0x4B420100u

/* PARAM */
#define KB_PARAM_CARRIERS_SHIFT 0
#define KB_PARAM_CARRIERS_MASK 0x000000FFu
#define KB_PARAM_LANES_SHIFT 8
#define KB_PARAM_LANES_MASK 0x0000FF00u
#define KB_PARAM_ROWS_SHIFT 16
#define KB_PARAM_ROWS_MASK 0x01FF0000u

/* CTRL */
#define KB_CTRL_SNAP 0x00000001u
#define KB_CTRL_SNAP_CLEAR 0x00000002u

/* alarm numbers a, at bit 8 c + a of IRQ_STATUS, IRQ_ENABLE and ALARM */
#define KB_ALARM_LOL 0
#define KB_ALARM_RATE 1
#define KB_ALARM_LINE_STOP 2
#define KB_ALARM_BACKPRESSURE 3
#define KB_ALARM_DROP 4
#define KB_ALARM_UNDERRUN 5
#define KB_ALARM_UNCORR 6
#define KB_ALARM_LOCK 7
#define KB_ALARMS_PER_CARRIER 8
#define KB_ALARM_SHIFT(c, a) (8u * (unsigned)(c) + (unsigned)(a))
#define KB_ALARM_BIT(c, a) (1u << KB_ALARM_SHIFT(c, a))
#define KB_ALARM_CARRIER_MASK(c) (0xFFu << (8u * (unsigned)(c)))

/* RX_CFG, applied at a receive block boundary */
#define KB_RX_CFG_ENABLE 0x00000001u
#define KB_RX_CFG_SKIP_OFF 0x00000002u
#define KB_RX_CFG_MASK 0x00000003u
#define KB_RX_CFG_RESET 0x00000000u

/* TX_CFG, applied at a transmit block start */
#define KB_TX_CFG_ENABLE 0x00000001u
#define KB_TX_CFG_MASK 0x00000001u
#define KB_TX_CFG_RESET 0x00000000u

/* WEIGHT, applied at a scheduling interval start */
#define KB_WEIGHT_SHIFT 0
#define KB_WEIGHT_MASK 0x000000FFu
#define KB_WEIGHT_RESET 0x00000001u

/* BP_LIMIT, applied with RX_CFG */
#define KB_BP_LIMIT_SHIFT 0
#define KB_BP_LIMIT_MASK 0x0000FFFFu
#define KB_BP_LIMIT_RESET 0x00000040u

/* PENDING */
#define KB_PENDING_RX_CFG 0x00000001u
#define KB_PENDING_TX_CFG 0x00000002u
#define KB_PENDING_WEIGHT 0x00000004u
#define KB_PENDING_BP_LIMIT 0x00000008u
#define KB_PENDING_MASK 0x0000000Fu

/* STATUS */
#define KB_STATUS_RX_STATE_SHIFT 0
#define KB_STATUS_RX_STATE_MASK 0x00000003u
#define KB_STATUS_ACTIVE 0x00000004u
#define KB_STATUS_TX_RUNNING 0x00000008u
#define KB_STATUS_CLEARING 0x00000010u
#define KB_RX_STATE_HUNT 0u
#define KB_RX_STATE_CONFIRM 1u
#define KB_RX_STATE_LOCK 2u

/* RX_HEADER */
#define KB_RX_HEADER_MASK 0x000FFFFFu
#define KB_RX_HEADER_SEQUENCE_SHIFT 0
#define KB_RX_HEADER_SEQUENCE_MASK 0x0000FFFFu
#define KB_RX_HEADER_JUSTIFY 0x00010000u

/* counters wrap at 32 bits, SLOTS at 48 bits */
#define KB_SLOTS_HI_MASK 0x0000FFFFu
#define KB_SLOTS_MIN_EMPTY 0xFFFFFFFFu

#endif
