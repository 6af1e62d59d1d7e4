/* Nessebar-LLC slice registers, matching the register tables of doc/interface.rst */

#ifndef NB_LLC_REGS_H
#define NB_LLC_REGS_H

/* General block */
#define NB_ID                     0x000u
#define NB_VERSION                0x004u
#define NB_CONFIG0                0x008u
#define NB_CONFIG1                0x00Cu
#define NB_STATUS                 0x010u
#define NB_IRQ_STATUS             0x014u
#define NB_IRQ_ENABLE             0x018u

#define NB_ID_VALUE               0x4E424C43u

#define NB_VERSION_MINOR_SHIFT    0u
#define NB_VERSION_MINOR_MASK     0x0000FFFFu
#define NB_VERSION_MAJOR_SHIFT    16u
#define NB_VERSION_MAJOR_MASK     0xFFFF0000u

#define NB_CONFIG0_LLC_SETS_SHIFT 0u
#define NB_CONFIG0_LLC_SETS_MASK  0x0000FFFFu
#define NB_CONFIG0_LLC_WAYS_SHIFT 16u
#define NB_CONFIG0_LLC_WAYS_MASK  0x00FF0000u
#define NB_CONFIG0_SF_WAYS_SHIFT  24u
#define NB_CONFIG0_SF_WAYS_MASK   0xFF000000u

#define NB_CONFIG1_SF_SETS_SHIFT  0u
#define NB_CONFIG1_SF_SETS_MASK   0x0000FFFFu
#define NB_CONFIG1_MSHRS_SHIFT    16u
#define NB_CONFIG1_MSHRS_MASK     0x00FF0000u
#define NB_CONFIG1_WBBS_SHIFT     24u
#define NB_CONFIG1_WBBS_MASK      0xFF000000u

#define NB_STATUS_INIT_DONE       (1u << 0)
#define NB_STATUS_FLUSH_BUSY      (1u << 1)
#define NB_STATUS_FLUSH_DONE      (1u << 2)
#define NB_STATUS_RECLAIM_BUSY    (1u << 3)
#define NB_STATUS_RECLAIM_DONE    (1u << 4)
#define NB_STATUS_MAINT_BUSY      (1u << 5)
#define NB_STATUS_MAINT_DONE      (1u << 6)
#define NB_STATUS_MAINT_REJECTED  (1u << 7)

/* Bits of NB_IRQ_STATUS (write 1 to clear) and NB_IRQ_ENABLE */
#define NB_IRQ_DATA_UE            (1u << 0)
#define NB_IRQ_TAG_UE             (1u << 1)
#define NB_IRQ_SF_UE              (1u << 2)
#define NB_IRQ_AXI_READ           (1u << 3)
#define NB_IRQ_AXI_WRITE          (1u << 4)
#define NB_IRQ_PROTOCOL           (1u << 5)
#define NB_IRQ_IO                 (1u << 6)
#define NB_IRQ_MAINT_DONE         (1u << 8)
#define NB_IRQ_FLUSH_DONE         (1u << 9)
#define NB_IRQ_RECLAIM_DONE       (1u << 10)

/* Learning block */
#define NB_LEARN_CTRL             0x100u
#define NB_VERDICT_LO             0x104u
#define NB_VERDICT_HI             0x108u
#define NB_VERDICT_COUNT          0x10Cu
#define NB_STATS_CTRL             0x110u

#define NB_LEARN_CTRL_STATIC          (1u << 0)
#define NB_LEARN_CTRL_STATIC_N_SHIFT  4u
#define NB_LEARN_CTRL_STATIC_N_MASK   0x000000F0u
#define NB_LEARN_STATIC_N_MAX         8u

#define NB_STATS_CTRL_CLEAR       (1u << 0)

/* Per-class statistics, class k from 0 to 4 */
#define NB_CLASSES                5u
#define NB_CLASS_HITS(k)          (0x140u + 0x10u * (k))
#define NB_CLASS_ALLOCS(k)        (0x144u + 0x10u * (k))
#define NB_CLASS_BYPASSES(k)      (0x148u + 0x10u * (k))
#define NB_CLASS_DEAD_HINTS(k)    (0x14Cu + 0x10u * (k))

/* Error block */
#define NB_ERR_DATA_CE            0x200u
#define NB_ERR_DATA_UE            0x204u
#define NB_ERR_TAG_CE             0x208u
#define NB_ERR_TAG_UE             0x20Cu
#define NB_ERR_SF_CE              0x210u
#define NB_ERR_SF_UE              0x214u
#define NB_ERR_AXI_READ           0x218u
#define NB_ERR_AXI_WRITE          0x21Cu
#define NB_ERR_PROTOCOL           0x220u
#define NB_ERR_IO                 0x224u
#define NB_ERR_CTRL               0x230u
#define NB_ERR_FIRST_INFO         0x234u
#define NB_ERR_FIRST_ADDR_LO      0x238u
#define NB_ERR_FIRST_ADDR_HI      0x23Cu
#define NB_DAMAGE_STATUS          0x240u
#define NB_DAMAGE_COUNT           0x244u
#define NB_DAMAGE_CTRL            0x248u

#define NB_ERR_CTRL_CLEAR_FIRST   (1u << 0)
#define NB_ERR_CTRL_CLEAR_COUNTS  (1u << 1)

#define NB_ERR_FIRST_KIND_SHIFT   0u
#define NB_ERR_FIRST_KIND_MASK    0x0000000Fu
#define NB_ERR_FIRST_WAY_SHIFT    4u
#define NB_ERR_FIRST_WAY_MASK     0x000000F0u
#define NB_ERR_FIRST_BANK_SHIFT   8u
#define NB_ERR_FIRST_BANK_MASK    0x00000300u
#define NB_ERR_FIRST_ROW_SHIFT    10u
#define NB_ERR_FIRST_ROW_MASK     0x000FFC00u
#define NB_ERR_FIRST_ADDR_VALID   (1u << 30)
#define NB_ERR_FIRST_VALID        (1u << 31)

#define NB_ERR_FIRST_ADDR_LO_MASK 0xFFFFFFC0u
#define NB_ERR_FIRST_ADDR_HI_MASK 0x0000FFFFu

/* Values of NB_ERR_FIRST_INFO.KIND */
#define NB_ERR_KIND_DATA_CE       0u
#define NB_ERR_KIND_DATA_UE       1u
#define NB_ERR_KIND_TAG_CE        2u
#define NB_ERR_KIND_TAG_UE        3u
#define NB_ERR_KIND_SF_CE         4u
#define NB_ERR_KIND_SF_UE         5u
#define NB_ERR_KIND_AXI_READ      6u
#define NB_ERR_KIND_AXI_WRITE     7u
#define NB_ERR_KIND_PROTOCOL      8u
#define NB_ERR_KIND_IO            9u

#define NB_DAMAGE_STATUS_LLC_MARKED   (1u << 0)
#define NB_DAMAGE_STATUS_SF_MARKED    (1u << 1)
#define NB_DAMAGE_STATUS_CLEAR_BUSY   (1u << 2)

#define NB_DAMAGE_COUNT_LLC_SHIFT 0u
#define NB_DAMAGE_COUNT_LLC_MASK  0x0000FFFFu
#define NB_DAMAGE_COUNT_SF_SHIFT  16u
#define NB_DAMAGE_COUNT_SF_MASK   0xFFFF0000u

#define NB_DAMAGE_CTRL_CLEAR      (1u << 0)

/* Resource block */
#define NB_MEM_CAPS               0x300u
#define NB_MSHR_CAPS              0x304u
#define NB_SCRUB_CTRL             0x308u

#define NB_MEM_CAPS_READ_SHIFT    0u
#define NB_MEM_CAPS_READ_MASK     0x0000003Fu
#define NB_MEM_CAPS_WRITE_SHIFT   8u
#define NB_MEM_CAPS_WRITE_MASK    0x00003F00u
#define NB_MEM_CAP_MAX            48u

#define NB_MSHR_CAPS_IO_SHIFT     0u
#define NB_MSHR_CAPS_IO_MASK      0x0000003Fu
#define NB_MSHR_CAPS_MAINT_SHIFT  8u
#define NB_MSHR_CAPS_MAINT_MASK   0x00003F00u
#define NB_MSHR_CAP_MAX           32u

#define NB_SCRUB_CTRL_ENABLE          (1u << 0)
#define NB_SCRUB_CTRL_INTERVAL_SHIFT  16u
#define NB_SCRUB_CTRL_INTERVAL_MASK   0xFFFF0000u
#define NB_SCRUB_INTERVAL_MIN         16u

/* Maintenance block */
#define NB_MAINT_CMD              0x400u
#define NB_MAINT_START_LO         0x404u
#define NB_MAINT_START_HI         0x408u
#define NB_MAINT_END_LO           0x40Cu
#define NB_MAINT_END_HI           0x410u
#define NB_MAINT_SETWAY           0x414u

#define NB_MAINT_CMD_OP_SHIFT     0u
#define NB_MAINT_CMD_OP_MASK      0x00000007u
#define NB_MAINT_OP_RANGE_CLEAN         1u
#define NB_MAINT_OP_RANGE_CLEAN_INVAL   2u
#define NB_MAINT_OP_SETWAY_CLEAN        3u
#define NB_MAINT_OP_SETWAY_CLEAN_INVAL  4u
#define NB_MAINT_OP_FULL_FLUSH          5u

#define NB_MAINT_ADDR_LO_MASK     0xFFFFFFC0u
#define NB_MAINT_ADDR_HI_MASK     0x0000FFFFu

#define NB_MAINT_SETWAY_SET_SHIFT 0u
#define NB_MAINT_SETWAY_SET_MASK  0x000007FFu
#define NB_MAINT_SETWAY_WAY_SHIFT 16u
#define NB_MAINT_SETWAY_WAY_MASK  0x000F0000u

/* Partitions, p from 0 to 15 */
#define NB_PARTS                  16u
#define NB_PART_WAYMASK(p)        (0x500u + 0x10u * (p))
#define NB_PART_LIMIT(p)          (0x504u + 0x10u * (p))
#define NB_PART_OCCUPANCY(p)      (0x508u + 0x10u * (p))

#define NB_PART_WAYMASK_MASK      0x0000FFFFu
#define NB_PART_LIMIT_MASK        0x0000FFFFu
#define NB_PART_OCCUPANCY_MASK    0x0000FFFFu

/* Learning counters, core c from 0 to 15 */
#define NB_CORES                  16u
#define NB_LEARN_L(c)             (0x600u + 0x10u * (c))
#define NB_LEARN_E(c)             (0x604u + 0x10u * (c))
#define NB_LEARN_E4(c)            (0x608u + 0x10u * (c))

/* Byte k of NB_LEARN_L holds L(k), byte k of NB_LEARN_E holds E(k), k from 0 to 3 */
#define NB_LEARN_BYTE_SHIFT(k)    (8u * (k))
#define NB_LEARN_BYTE_MASK(k)     (0xFFu << (8u * (k)))

#define NB_LEARN_E4_E4_SHIFT      0u
#define NB_LEARN_E4_E4_MASK       0x000000FFu
#define NB_LEARN_E4_SAMPLES_SHIFT 8u
#define NB_LEARN_E4_SAMPLES_MASK  0x00007F00u

#endif
