/* Bandwidth regulator register offsets and fields */
#ifndef CRL_MBR_REGS_H
#define CRL_MBR_REGS_H

#define CRL_MBR_PARTITIONS 16u

/* Rates are 2.12 beats per cycle, levels s12.12 beats sign-extended to 32 bits */
#define CRL_MBR_FRACTION_BITS 12u
#define CRL_MBR_RATE_MASK 0x00003FFFu
#define CRL_MBR_RATE_ONE 0x00001000u

/* Identification */
#define CRL_MBR_ID 0x000u
#define CRL_MBR_ID_VALUE 0x4D425247u

#define CRL_MBR_VERSION 0x004u
#define CRL_MBR_VERSION_MINOR_MASK 0x0000FFFFu
#define CRL_MBR_VERSION_MINOR_SHIFT 0u
#define CRL_MBR_VERSION_MAJOR_MASK 0xFFFF0000u
#define CRL_MBR_VERSION_MAJOR_SHIFT 16u
#define CRL_MBR_VERSION_VALUE 0x00010000u

/* Global configuration */
#define CRL_MBR_CTRL 0x008u
#define CRL_MBR_CTRL_ENABLE 0x00000001u
#define CRL_MBR_CTRL_RESET 0x00000001u

#define CRL_MBR_PORT_RATE 0x00Cu
#define CRL_MBR_PORT_RATE_RATE_MASK 0x00003FFFu
#define CRL_MBR_PORT_RATE_RESET 0x00002000u

#define CRL_MBR_DEPTHS 0x010u
#define CRL_MBR_DEPTHS_READ_MASK 0x000000FFu
#define CRL_MBR_DEPTHS_READ_SHIFT 0u
#define CRL_MBR_DEPTHS_WRITE_MASK 0x0000FF00u
#define CRL_MBR_DEPTHS_WRITE_SHIFT 8u
#define CRL_MBR_DEPTHS_PARTS_MASK 0x00FF0000u
#define CRL_MBR_DEPTHS_PARTS_SHIFT 16u

/* Port bucket level, read only */
#define CRL_MBR_PORT_LEVEL 0x014u
#define CRL_MBR_PORT_LEVEL_RESET 0x00004000u

/* Error record, ERROR and WRITE are write 1 to clear */
#define CRL_MBR_ERR_STATUS 0x020u
#define CRL_MBR_ERR_STATUS_ERROR 0x00000001u
#define CRL_MBR_ERR_STATUS_WRITE 0x00000002u

#define CRL_MBR_ERR_ADDR_LO 0x024u

#define CRL_MBR_ERR_ADDR_HI 0x028u
#define CRL_MBR_ERR_ADDR_HI_MASK 0x0000FFFFu

#define CRL_MBR_ERR_ID 0x02Cu
#define CRL_MBR_ERR_ID_MASK 0x000003FFu

/* Any write clears the counter */
#define CRL_MBR_ERR_COUNT 0x030u

#define CRL_MBR_IRQ_ENABLE 0x034u
#define CRL_MBR_IRQ_ENABLE_ERROR 0x00000001u

/* Partition registers */
#define CRL_MBR_PART_BASE 0x100u
#define CRL_MBR_PART_STRIDE 0x40u
#define CRL_MBR_PART_REG(p, offset) (CRL_MBR_PART_BASE + (p) * CRL_MBR_PART_STRIDE + (offset))

#define CRL_MBR_MIN_RATE(p) CRL_MBR_PART_REG((p), 0x00u)
#define CRL_MBR_MIN_RATE_RESET 0x00000000u

#define CRL_MBR_MAX_RATE(p) CRL_MBR_PART_REG((p), 0x04u)
#define CRL_MBR_MAX_RATE_RESET 0x00002000u

/* A written 0 is stored as 1 */
#define CRL_MBR_BURST(p) CRL_MBR_PART_REG((p), 0x08u)
#define CRL_MBR_BURST_BEATS_MASK 0x00000FFFu
#define CRL_MBR_BURST_RESET 0x00000040u

#define CRL_MBR_LIMIT(p) CRL_MBR_PART_REG((p), 0x0Cu)
#define CRL_MBR_LIMIT_HARD_LIMIT 0x00000001u

/* Partition counters, any write clears */
#define CRL_MBR_READ_BEATS(p) CRL_MBR_PART_REG((p), 0x10u)
#define CRL_MBR_WRITE_BEATS(p) CRL_MBR_PART_REG((p), 0x14u)
#define CRL_MBR_THROTTLED(p) CRL_MBR_PART_REG((p), 0x18u)

/* Bucket levels, read only */
#define CRL_MBR_MIN_LEVEL(p) CRL_MBR_PART_REG((p), 0x1Cu)
#define CRL_MBR_MAX_LEVEL(p) CRL_MBR_PART_REG((p), 0x20u)
#define CRL_MBR_LEVEL_RESET 0x00040000u

#endif
