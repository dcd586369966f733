#ifndef DMI_IFU_REGS_H
#define DMI_IFU_REGS_H

/* REGISTER OFFSETS */
#define DMI_IFU_CTRL 0x00u
#define DMI_IFU_LEAD 0x08u
#define DMI_IFU_STATUS 0x10u
#define DMI_IFU_DEMAND_MISS 0x20u
#define DMI_IFU_MISS_STALL 0x28u
#define DMI_IFU_PF_ISSUED 0x30u
#define DMI_IFU_PF_USED 0x38u
#define DMI_IFU_PF_LATE 0x40u
#define DMI_IFU_PF_UNUSED 0x48u
#define DMI_IFU_RAS_DROP 0x50u

/* CTRL */
#define DMI_IFU_CTRL_PF_ENABLE_SHIFT 0u
#define DMI_IFU_CTRL_PF_ENABLE_MASK 0x1ull
#define DMI_IFU_CTRL_HINT_ENABLE_SHIFT 1u
#define DMI_IFU_CTRL_HINT_ENABLE_MASK 0x2ull /* variant B only, reads zero in variant F */

/* LEAD, in fetch blocks */
#define DMI_IFU_LEAD_INIT_SHIFT 0u
#define DMI_IFU_LEAD_INIT_MASK 0x3full
#define DMI_IFU_LEAD_MIN_SHIFT 8u
#define DMI_IFU_LEAD_MIN_MASK 0x3f00ull
#define DMI_IFU_LEAD_MAX_SHIFT 16u
#define DMI_IFU_LEAD_MAX_MASK 0x3f0000ull
#define DMI_IFU_LEAD_LIMIT 32u /* a larger field value is written as 32 */

/* STATUS, read only */
#define DMI_IFU_STATUS_VARIANT_SHIFT 0u
#define DMI_IFU_STATUS_VARIANT_MASK 0x1ull
#define DMI_IFU_STATUS_LEAD_SHIFT 8u
#define DMI_IFU_STATUS_LEAD_MASK 0x3f00ull

/* RESET VALUES */
#define DMI_IFU_CTRL_RESET 0x1ull
#define DMI_IFU_LEAD_RESET 0x200410ull
#define DMI_IFU_COUNTER_RESET 0x0ull

#endif
