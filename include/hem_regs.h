#ifndef HEM_REGS_H
#define HEM_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define HEM_ID                     0x000u
#define HEM_VRFS                   0x004u
#define HEM_PARTITIONS             0x008u
#define HEM_STATUS                 0x00Cu
#define HEM_IRQ_STATUS             0x010u
#define HEM_IRQ_ENABLE             0x014u
#define HEM_MAX_WEIGHT             0x018u
#define HEM_SCRUB_PERIOD           0x01Cu
#define HEM_MAP_VRF                0x020u
#define HEM_MAP_PARTITION          0x024u
#define HEM_MAP_STATUS             0x028u
#define HEM_RING_STOPPED           0x02Cu

#define HEM_ID_VALUE               0x48454D01u

#define HEM_STATUS_INIT_DONE       (1u << 0)

#define HEM_IRQ_CPL                (1u << 0)
#define HEM_IRQ_RING_ERROR         (1u << 1)
#define HEM_IRQ_MAP_REFUSED        (1u << 2)
#define HEM_IRQ_ECC                (1u << 3)
#define HEM_IRQ_RESV_REFUSED       (1u << 4)
#define HEM_IRQ_SCRUB              (1u << 5)
#define HEM_IRQ_FAULT              (1u << 6)
#define HEM_IRQ_ALL                0x7Fu

#define HEM_MAX_WEIGHT_MASK        0xFFu
#define HEM_SCRUB_PERIOD_MASK      0xFFu
#define HEM_MAP_VRF_MASK           0xFFFu
#define HEM_MAP_PARTITION_MASK     0xFu
#define HEM_MAP_STATUS_REFUSED     (1u << 1)

/* ACCOUNT REGISTERS */
#define HEM_ACCT_SELECT            0x040u
#define HEM_ACCT_RESERVATION       0x044u
#define HEM_ACCT_CAP               0x048u
#define HEM_ACCT_USED              0x04Cu
#define HEM_CLASS_FREE             0x050u
#define HEM_CLASS_DEFERRED         0x054u
#define HEM_ACCT_STATUS            0x058u

#define HEM_ACCT_SELECT_PARTITION_MASK  0xFu
#define HEM_ACCT_SELECT_CLASS_SHIFT     8u
#define HEM_ACCT_SELECT_CLASS_MASK      (0x1Fu << HEM_ACCT_SELECT_CLASS_SHIFT)
#define HEM_ACCT_SELECT(p, c) \
    (((uint32_t)(p) & HEM_ACCT_SELECT_PARTITION_MASK) | \
     (((uint32_t)(c) << HEM_ACCT_SELECT_CLASS_SHIFT) & HEM_ACCT_SELECT_CLASS_MASK))
#define HEM_ACCT_VALUE_MASK        0x1FFFFu
#define HEM_ACCT_STATUS_REFUSED    (1u << 0)

#define HEM_CLASS_IPV6(stage)      ((uint32_t)(stage))
#define HEM_CLASS_IPV4(stage)      (8u + (uint32_t)(stage))
#define HEM_CLASS_OVF              16u
#define HEM_TREE_CLASS_RESERVE     2u
/* LOOKUP-PATH ECC */
#define HEM_ECC_LOG_STATUS         0x060u
#define HEM_ECC_LOG_WORD           0x064u
#define HEM_ECC_LOG_SYNDROME       0x068u
#define HEM_ECC_CORRECTED          0x06Cu
#define HEM_ECC_UNCORRECTABLE      0x070u
#define HEM_FAULT_VRF              0x074u
#define HEM_FAULT_STATUS           0x078u
#define HEM_FAULT_LAST             0x07Cu

#define HEM_ECC_LOG_VALID          (1u << 0)
#define HEM_ECC_LOG_OVERFLOW       (1u << 1)
#define HEM_ECC_LOG_REPLICA        (1u << 4)
#define HEM_ECC_LOG_SOURCE_SHIFT   8u
#define HEM_ECC_LOG_SOURCE_MASK    (0x1Fu << HEM_ECC_LOG_SOURCE_SHIFT)
#define HEM_ECC_SOURCE_ROOT        17u
#define HEM_ECC_SOURCE_DEFAULT     18u
#define HEM_ECC_LOG_WORD_MASK      0x1FFFFu
#define HEM_ECC_SYNDROME_MASK      0x1FFu
#define HEM_ECC_SYNDROME_PARITY    (1u << 8)
#define HEM_ECC_GRANULE_SHIFT      16u
#define HEM_ECC_GRANULE_MASK       (0x1Fu << HEM_ECC_GRANULE_SHIFT)
#define HEM_FAULT_VRF_MASK         0xFFFu
#define HEM_FAULT_STATUS_FAULTED   (1u << 0)
#define HEM_FAULT_COUNT_SHIFT      16u
#define HEM_FAULT_COUNT_MASK       (0x1FFFu << HEM_FAULT_COUNT_SHIFT)
#define HEM_FAULT_LAST_VRF_MASK    0xFFFu
#define HEM_FAULT_LAST_VALID       (1u << 31)
/* SCRUBBER REGISTERS */
#define HEM_SCRUB_CTRL             0x080u
#define HEM_SCRUB_CORRECTED        0x084u
#define HEM_SCRUB_UNCORRECTABLE    0x088u
#define HEM_SCRUB_LOST             0x08Cu
#define HEM_SCRUB_DROPPED          0x090u
#define HEM_SCRUB_PASSES           0x094u
#define HEM_SCRUB_PASS_FRAMES      0x098u
#define HEM_SCRUB_LOG              0x09Cu

#define HEM_SCRUB_CTRL_ENABLE      (1u << 0)
#define HEM_SCRUB_CTRL_CLEAR       (1u << 1)

#define HEM_SCRUB_LOG_VALID        (1u << 31)
#define HEM_SCRUB_LOG_MORE         (1u << 30)
#define HEM_SCRUB_LOG_TARGET_SHIFT 24u
#define HEM_SCRUB_LOG_TARGET_MASK  (0x3u << HEM_SCRUB_LOG_TARGET_SHIFT)
#define HEM_SCRUB_LOG_FAMILY       (1u << 23)
#define HEM_SCRUB_LOG_STAGE_SHIFT  20u
#define HEM_SCRUB_LOG_STAGE_MASK   (0x7u << HEM_SCRUB_LOG_STAGE_SHIFT)
#define HEM_SCRUB_LOG_ADDR_MASK    0x1FFFFu
#define HEM_SCRUB_TARGET_NODE      0u
#define HEM_SCRUB_TARGET_ROOT      1u
#define HEM_SCRUB_TARGET_DEFAULT   2u

/* VRF COUNTER REGISTERS */
#define HEM_CTR_VRF                0x0A0u
#define HEM_CTR_CTRL               0x0A4u
#define HEM_CTR_HIT_LO             0x0A8u
#define HEM_CTR_HIT_HI             0x0ACu
#define HEM_CTR_MISS_LO            0x0B0u
#define HEM_CTR_MISS_HI            0x0B4u
#define HEM_CTR_ERROR_LO           0x0B8u
#define HEM_CTR_ERROR_HI           0x0BCu

#define HEM_CTR_VRF_MASK           0xFFFu
#define HEM_CTR_CTRL_SNAPSHOT      (1u << 0)
#define HEM_CTR_CTRL_CLEAR         (1u << 1)
#define HEM_CTR_HI_MASK            0xFFFFu

/* WALK CHUNK REGISTER */
#define HEM_WALK_CHUNK             0x0C0u
#define HEM_WALK_CHUNK_FRAMES_MASK 0xFFu
#define HEM_WALK_CHUNK_RESET       16u

/* PARTITION REGISTERS */
#define HEM_PART_BASE              0x100u
#define HEM_PART_STRIDE            0x40u
#define HEM_PART_REG(p, off)       (HEM_PART_BASE + HEM_PART_STRIDE * (uint32_t)(p) + (off))

#define HEM_CMD_BASE_LO            0x00u
#define HEM_CMD_BASE_HI            0x04u
#define HEM_CMD_SIZE               0x08u
#define HEM_CMD_PROD               0x0Cu
#define HEM_CMD_CONS               0x10u
#define HEM_CPL_BASE_LO            0x14u
#define HEM_CPL_BASE_HI            0x18u
#define HEM_CPL_SIZE               0x1Cu
#define HEM_CPL_PROD               0x20u
#define HEM_CPL_CONS               0x24u
#define HEM_WEIGHT                 0x28u
#define HEM_CTRL                   0x2Cu
#define HEM_PART_STATUS            0x30u

#define HEM_CMD_BASE_LO_MASK       0xFFFFFFE0u
#define HEM_CPL_BASE_LO_MASK       0xFFFFFFF0u
#define HEM_RING_SIZE_MASK         0xFu
#define HEM_RING_SIZE_MIN          1u
#define HEM_RING_SIZE_MAX          15u
#define HEM_RING_INDEX_MASK        0xFFFFu
#define HEM_WEIGHT_MASK            0xFFu

#define HEM_CTRL_ENABLE            (1u << 0)
#define HEM_CTRL_RESTART           (1u << 1)

#define HEM_PART_STATUS_STOPPED    (1u << 0)
#define HEM_PART_STATUS_RESP_SHIFT 1u
#define HEM_PART_STATUS_RESP_MASK  (0x3u << HEM_PART_STATUS_RESP_SHIFT)
#define HEM_PART_STATUS_PHASE      (1u << 3)

#define HEM_AXI_RESP_SLVERR        2u
#define HEM_AXI_RESP_DECERR        3u

/* COMMAND */
#define HEM_CMD_BYTES              32u
#define HEM_OP_INSERT              1u
#define HEM_OP_DELETE              2u
#define HEM_FAMILY_IPV4            0u
#define HEM_FAMILY_IPV6            1u

#define HEM_CMD_OFF_PREFIX         0u
#define HEM_CMD_OFF_NEXT_HOP       16u
#define HEM_CMD_OFF_VRF            20u
#define HEM_CMD_OFF_LENGTH         22u
#define HEM_CMD_OFF_FLAGS          23u
#define HEM_CMD_OFF_COOKIE         24u

#define HEM_CMD_NEXT_HOP_MASK      0xFFFFFu
#define HEM_CMD_VRF_MASK           0xFFFu
#define HEM_CMD_FLAGS_FAMILY       (1u << 0)
#define HEM_CMD_FLAGS_OP_SHIFT     4u
#define HEM_CMD_FLAGS_OP_MASK      (0xFu << HEM_CMD_FLAGS_OP_SHIFT)

/* Little endian. An IPv4 prefix is in prefix[0..3], an IPv6 prefix has its
   first address byte in prefix[15]. */
struct hem_cmd {
    uint8_t  prefix[16];
    uint32_t next_hop;
    uint16_t vrf;
    uint8_t  length;
    uint8_t  flags;
    uint64_t cookie;
};

/* COMPLETION */
#define HEM_CPL_BYTES              16u
#define HEM_CPL_OFF_COOKIE         0u
#define HEM_CPL_OFF_STATUS         8u
#define HEM_CPL_OFF_PARTITION      9u
#define HEM_CPL_OFF_FLAGS          15u
#define HEM_CPL_FLAGS_PHASE        (1u << 7)

struct hem_cpl {
    uint64_t cookie;
    uint8_t  status;
    uint8_t  partition;
    uint8_t  reserved[5];
    uint8_t  flags;
};

#define HEM_ST_SUCCESS             0u
#define HEM_ST_NOT_FOUND           1u
#define HEM_ST_CAP_EXCEEDED        2u
#define HEM_ST_NO_SPACE            3u
#define HEM_ST_TREE_FULL           4u
#define HEM_ST_OVF_FULL            5u
#define HEM_ST_BAD_CMD             6u
#define HEM_ST_ECC_ERROR           7u
#define HEM_ST_PARTIAL             8u
#define HEM_ST_UNSUPPORTED         9u

#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(struct hem_cmd) == HEM_CMD_BYTES, "command layout");
_Static_assert(sizeof(struct hem_cpl) == HEM_CPL_BYTES, "completion layout");
#endif

#endif
