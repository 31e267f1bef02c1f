/* gebze-nbbo control registers */

#ifndef GZ_REGS_H
#define GZ_REGS_H

#include <stdint.h>

/* Block registers */
#define GZ_ID                   0x000u
#define GZ_BUILD                0x004u
#define GZ_COMMIT               0x008u
#define GZ_STATUS               0x00Cu
#define GZ_EPOCH                0x010u
#define GZ_HALT                 0x014u
#define GZ_STALE                0x018u
#define GZ_GAP                  0x01Cu
#define GZ_COMMIT_ERROR         0x020u
#define GZ_RESYNC               0x024u
#define GZ_OUT_SEQ_LO           0x028u
#define GZ_OUT_SEQ_HI           0x02Cu
#define GZ_COUNTER_CLEAR        0x030u

#define GZ_ID_VALUE             0x475A0100u
#define GZ_ID_BLOCK_CODE        0x475Au
#define GZ_ID_VERSION_MAJOR     1u
#define GZ_ID_VERSION_MINOR     0u

/* ID fields */
#define GZ_ID_CODE(r)           (((r) >> 16) & 0xFFFFu)
#define GZ_ID_MAJOR(r)          (((r) >> 8) & 0xFFu)
#define GZ_ID_MINOR(r)          ((r) & 0xFFu)

/* BUILD fields */
#define GZ_BUILD_MONTAGE        (1u << 0)
#define GZ_BUILD_VENUES(r)      (((r) >> 8) & 0xFFu)
#define GZ_BUILD_SYMBOLS(r)     (((r) >> 16) & 0xFFFFu)

/* STATUS bits */
#define GZ_STATUS_INIT_DONE     (1u << 0)
#define GZ_STATUS_COMMIT_PENDING (1u << 1)
#define GZ_STATUS_SWEEP_ACTIVE  (1u << 2)
#define GZ_STATUS_COMMIT_ERROR  (1u << 3)

#define GZ_COMMIT_GO            (1u << 0)
#define GZ_COMMIT_ERROR_BIT     (1u << 0)
#define GZ_EPOCH_MASK           0xFFFFu
#define GZ_VENUE_MASK_ALL       0xFFFFu

/* Configuration sets, venue v at offset plus 4v */
#define GZ_SHADOW_BASE          0x400u
#define GZ_ACTIVE_BASE          0x600u

#define GZ_VENUE_MASK           0x000u
#define GZ_TIE_RULE             0x004u
#define GZ_STALE_TIMEOUT        0x008u
#define GZ_RANK(v)              (0x040u + 4u * (v))
#define GZ_SHARE(v)             (0x080u + 4u * (v))
#define GZ_CREDIT_MAX(v)        (0x0C0u + 4u * (v))
#define GZ_POOL_LIMIT(v)        (0x100u + 4u * (v))

#define GZ_SHADOW(offset)       (GZ_SHADOW_BASE + (offset))
#define GZ_ACTIVE(offset)       (GZ_ACTIVE_BASE + (offset))

#define GZ_TIE_SIZE_TIME_RANK   0u
#define GZ_TIE_TIME_RANK        1u

#define GZ_RANK_MASK            0xFu
#define GZ_SHARE_MASK           0x1FFu
#define GZ_CREDIT_MAX_MASK      0x1Fu
#define GZ_POOL_LIMIT_MASK      0x3FFu

/* Commit limits */
#define GZ_SHARE_TOTAL_MAX      224u
#define GZ_CREDIT_MAX_LIMIT     16u

/* Reset values of both sets */
#define GZ_RESET_VENUE_MASK     0xFFFFu
#define GZ_RESET_TIE_RULE       GZ_TIE_SIZE_TIME_RANK
#define GZ_RESET_STALE_TIMEOUT  0u
#define GZ_RESET_RANK(v)        (v)
#define GZ_RESET_SHARE          14u
#define GZ_RESET_CREDIT_MAX     8u
#define GZ_RESET_POOL_LIMIT     32u

/* Counters of venue v; read the low word first */
#define GZ_COUNTER_BASE         0x800u
#define GZ_COUNTER_STRIDE       0x20u
#define GZ_COUNTER(v, offset)   (GZ_COUNTER_BASE + GZ_COUNTER_STRIDE * (v) + (offset))

#define GZ_ACCEPTED_LO          0x00u
#define GZ_ACCEPTED_HI          0x04u
#define GZ_REJECTED_LO          0x08u
#define GZ_REJECTED_HI          0x0Cu
#define GZ_DROPPED_LO           0x10u
#define GZ_DROPPED_HI           0x14u
#define GZ_MAX_DEPTH            0x18u

#define GZ_COUNTER_HI_MASK      0xFFFFu
#define GZ_MAX_DEPTH_MASK       0x3FFu

#define GZ_NUM_VENUES           16u

/* Read a 48-bit counter; the low read captures the upper half */
static inline uint64_t gz_read_counter(uint32_t (*read32)(uint32_t offset), unsigned venue,
                                       uint32_t low_offset)
{
    uint64_t low = read32(GZ_COUNTER(venue, low_offset));
    uint64_t high = read32(GZ_COUNTER(venue, low_offset + 4u)) & GZ_COUNTER_HI_MASK;
    return (high << 32) | low;
}

/* Read the 64-bit output sequence number */
static inline uint64_t gz_read_out_seq(uint32_t (*read32)(uint32_t offset))
{
    uint64_t low = read32(GZ_OUT_SEQ_LO);
    uint64_t high = read32(GZ_OUT_SEQ_HI);
    return (high << 32) | low;
}

#endif /* GZ_REGS_H */
