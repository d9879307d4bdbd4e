/* ============================================================================
 * hep_regs.h : Hobart-EP register map for host software
 * ============================================================================ */

#ifndef HEP_REGS_H
#define HEP_REGS_H

/* ---------------------------------------------------------------------------
 * Functions, queues and BARs
 * ------------------------------------------------------------------------- */

#define HEP_NUM_VF                64u
#define HEP_NUM_QUEUE_PAIRS       128u
#define HEP_VF_LOCAL_QUEUES       8u
#define HEP_PF_VECTORS            32u
#define HEP_VF_VECTORS            8u

#define HEP_PF_BAR0_SIZE          0x100000u
#define HEP_VF_BAR0_SIZE          0x2000u

/* ---------------------------------------------------------------------------
 * PF BAR0 regions
 * ------------------------------------------------------------------------- */

#define HEP_PF_GLOBAL             0x00000u
#define HEP_PF_MAILBOX            0x08000u
#define HEP_PF_XLATE              0x10000u
#define HEP_PF_INVAL              0x18000u
#define HEP_PF_QUEUE              0x20000u
#define HEP_PF_QMAP               0x24000u
#define HEP_PF_QM_SETTINGS        0x26000u
#define HEP_PF_FAULTQ             0x30000u
#define HEP_PF_IRQ_MOD            0x31000u
#define HEP_PF_FLOW               0x40000u
#define HEP_PF_INSTMAP            0x50000u
#define HEP_PF_DEFACT             0x60000u
#define HEP_PF_ACL                0x70000u
#define HEP_PF_STATS              0x80000u
#define HEP_PF_CPL                0x90000u
#define HEP_PF_DMA_RX             0x94000u
#define HEP_PF_DMA_TX             0x98000u
#define HEP_PF_PORT0              0xA0000u
#define HEP_PF_PORT1              0xA8000u
#define HEP_PF_MSIX_TABLE         0xF0000u
#define HEP_PF_MSIX_PBA           0xF8000u

/* ---------------------------------------------------------------------------
 * Global registers
 * ------------------------------------------------------------------------- */

#define HEP_ID                    0x000u
#define HEP_BUILD                 0x008u
#define HEP_SCRATCH               0x010u
#define HEP_MBX_PENDING           0x020u

#define HEP_ID_VALUE              0x48455001u
#define HEP_BUILD_ACL             (1u << 0)
#define HEP_BUILD_PAGE_1G         (1u << 1)

/* ---------------------------------------------------------------------------
 * Mailbox, at HEP_PF_MAILBOX + vf * 128 and at VF BAR0 0x100
 * ------------------------------------------------------------------------- */

#define HEP_MBX_STRIDE            128u
#define HEP_MBX_PF_MSG(i)         (0x00u + (i) * 8u)
#define HEP_MBX_VF_MSG(i)         (0x20u + (i) * 8u)
#define HEP_MBX_CTRL              0x40u
#define HEP_MBX_PF_TO_VF          (1u << 0)
#define HEP_MBX_VF_TO_PF          (1u << 1)

/* ---------------------------------------------------------------------------
 * Translation settings and invalidation queue
 * ------------------------------------------------------------------------- */

#define HEP_XL_STRIDE             16u
#define HEP_XL_ROOT               0x0u
#define HEP_XL_CTRL               0x8u
#define HEP_XL_CTRL_LEVELS(n)     ((n) & 0x3u)
#define HEP_XL_CTRL_ENABLE        (1u << 8)
#define HEP_XL_WALKER_CAP         0x8u
#define HEP_XL_WALKER_CAP_RESET   16u

#define HEP_INV_CMD               0x00u
#define HEP_INV_ADDR              0x08u
#define HEP_INV_LEN               0x10u
#define HEP_INV_RECORD            0x18u
#define HEP_INV_STATUS            0x20u
#define HEP_INV_SCOPE_PAGE        0u
#define HEP_INV_SCOPE_RANGE       1u
#define HEP_INV_SCOPE_FUNCTION    2u
#define HEP_INV_CMD_VALUE(func, scope, cookie) \
  ((unsigned long long)(func) | ((unsigned long long)(scope) << 8) | \
   ((unsigned long long)(cookie) << 32))

/* ---------------------------------------------------------------------------
 * Queue pairs: PF at HEP_PF_QUEUE + q * 64, VF at VF BAR0 0x400 + l * 64
 * ------------------------------------------------------------------------- */

#define HEP_QUEUE_STRIDE          64u
#define HEP_RX_BASE               0x00u
#define HEP_RX_CTRL               0x08u
#define HEP_RX_HEAD               0x10u
#define HEP_RX_TAIL               0x18u
#define HEP_TX_BASE               0x20u
#define HEP_TX_CTRL               0x28u
#define HEP_TX_HEAD               0x30u
#define HEP_TX_TAIL               0x38u

#define HEP_RING_SIZE_LOG(n)      ((n) & 0xFu)
#define HEP_RING_ENABLE           (1u << 8)
#define HEP_RING_VECTOR(v)        (((v) & 0x1Fu) << 16)
#define HEP_RING_IRQ_ENABLE       (1u << 24)
#define HEP_RING_BUSY             (1u << 30)
#define HEP_RING_ERROR            (1u << 31)

#define HEP_QMAP_STRIDE           8u
#define HEP_QMAP_VALUE(func, l)   ((func) | ((l) << 8) | (1u << 16))
#define HEP_QM_WB_TIMER           0x00u
#define HEP_QM_IDLE_TIMER         0x08u

/* ---------------------------------------------------------------------------
 * Descriptors (16 bytes, little endian)
 * ------------------------------------------------------------------------- */

struct hep_desc {
  unsigned long long buffer;
  unsigned short     length;
  unsigned char      status;
  unsigned char      flags;
  unsigned int       reserved;
};

#define HEP_DESC_DONE             (1u << 0)
#define HEP_DESC_OK               0u
#define HEP_DESC_TOO_SMALL        1u
#define HEP_DESC_XLATE            2u
#define HEP_DESC_READ_ERROR       3u
#define HEP_DESC_BAD_LENGTH       4u

/* ---------------------------------------------------------------------------
 * Fault queue and fault records
 * ------------------------------------------------------------------------- */

#define HEP_FQ_BASE               0x00u
#define HEP_FQ_CTRL               0x08u
#define HEP_FQ_HEAD               0x10u
#define HEP_FQ_TAIL               0x18u
#define HEP_FQ_STATUS             0x20u
#define HEP_FQ_CTRL_ENABLE        (1u << 8)
#define HEP_FQ_STATUS_OVERFLOW    (1u << 0)

/* ---------------------------------------------------------------------------
 * MSI-X moderation, one register per vector in the function's register page
 * ------------------------------------------------------------------------- */

#define HEP_IRQ_MOD(v)            ((v) * 8u)
#define HEP_IRQ_MOD_INTERVAL(us)  ((us) & 0x3FFu)
#define HEP_IRQ_MOD_THRESHOLD(n)  (((n) & 0xFFu) << 16)
#define HEP_IRQ_MOD_TICK_CYCLES   450u

struct hep_fault_record {
  unsigned long long iova;
  unsigned char      func;
  unsigned char      reason;
  unsigned char      access;
  unsigned char      valid;
  unsigned int       reserved;
};

#define HEP_FAULT_NOT_PRESENT     1u
#define HEP_FAULT_PERMISSION      2u
#define HEP_FAULT_OUT_OF_RANGE    3u
#define HEP_FAULT_READ_ERROR      4u
#define HEP_FAULT_VF_DISABLED     5u

/* ---------------------------------------------------------------------------
 * Page-table entries
 * ------------------------------------------------------------------------- */

#define HEP_PTE_PRESENT           (1ull << 0)
#define HEP_PTE_READ              (1ull << 1)
#define HEP_PTE_WRITE             (1ull << 2)
#define HEP_PTE_LEAF              (1ull << 3)
#define HEP_PTE_ADDR_MASK         0x000FFFFFFFFFF000ull

/* ---------------------------------------------------------------------------
 * Flow command window: PF at HEP_PF_FLOW, VF at VF BAR0 0x200
 * ------------------------------------------------------------------------- */

#define HEP_FC_KEY                0x00u
#define HEP_FC_SRC_HI             0x08u
#define HEP_FC_SRC_LO             0x10u
#define HEP_FC_DST_HI             0x18u
#define HEP_FC_DST_LO             0x20u
#define HEP_FC_ACTION             0x28u
#define HEP_FC_GO                 0x30u
#define HEP_FC_STATUS             0x38u
#define HEP_FC_RESULT             0x40u

#define HEP_FC_OP_INSERT          0u
#define HEP_FC_OP_DELETE          1u
#define HEP_FC_RESULT_VALID       (1ull << 63)
#define HEP_FLOW_INSERTED         0u
#define HEP_FLOW_UPDATED          1u
#define HEP_FLOW_DELETED          2u
#define HEP_FLOW_NOT_FOUND        3u
#define HEP_FLOW_FULL             4u
#define HEP_FLOW_DENIED           5u

#define HEP_KEY_VALUE(func, ipv6, proto, sport, dport) \
  ((unsigned long long)(func) | ((unsigned long long)(ipv6) << 8) | \
   ((unsigned long long)(proto) << 16) | ((unsigned long long)(sport) << 32) | \
   ((unsigned long long)(dport) << 48))

#define HEP_ACT_DELIVER           0u
#define HEP_ACT_FORWARD           1u
#define HEP_ACT_DROP              2u
#define HEP_ACTION_VALUE(kind, queue) ((kind) | ((queue) << 8))

/* ---------------------------------------------------------------------------
 * Instance map and default actions
 * ------------------------------------------------------------------------- */

#define HEP_INSTMAP_ENTRY(port, vlan) (HEP_PF_INSTMAP + ((port) * 4096u + (vlan)) * 8u)
#define HEP_INSTMAP_VALUE(func)   ((func) | (1u << 8))
#define HEP_DEFACT_ENTRY(func)    (HEP_PF_DEFACT + (func) * 8u)

/* ---------------------------------------------------------------------------
 * ACL staging and commit
 * ------------------------------------------------------------------------- */

#define HEP_ACL_VALUE(i)          (0x00u + (i) * 8u)
#define HEP_ACL_MASK(i)           (0x28u + (i) * 8u)
#define HEP_ACL_ACTION            0x50u
#define HEP_ACL_COMMIT            0x58u
#define HEP_ACL_COMMIT_VALUE(rule, valid) ((rule) | ((unsigned)(valid) << 16))

/* ---------------------------------------------------------------------------
 * Counters
 * ------------------------------------------------------------------------- */

#define HEP_SNAP_CTRL             0x000u
#define HEP_SNAP_STATUS           0x008u
#define HEP_SNAP_DATA(c)          (0x100u + (c) * 8u)
#define HEP_SNAP_DONE             (1u << 0)

enum hep_counter {
  HEP_CNT_RX_DELIVERED   = 0,
  HEP_CNT_RX_FORWARDED   = 1,
  HEP_CNT_TX_SENT        = 2,
  HEP_CNT_MALFORMED      = 3,
  HEP_CNT_NO_INSTANCE    = 4,
  HEP_CNT_FLOW_DROP      = 5,
  HEP_CNT_ACL_DROP       = 6,
  HEP_CNT_MAC_ERROR      = 7,
  HEP_CNT_RX_OVERFLOW    = 8,
  HEP_CNT_NO_DESCRIPTOR  = 9,
  HEP_CNT_NOT_PRESENT    = 10,
  HEP_CNT_PERMISSION     = 11,
  HEP_CNT_OUT_OF_RANGE   = 12,
  HEP_CNT_READ_ERROR     = 13,
  HEP_CNT_VF_DISABLED    = 14,
  HEP_CNT_TX_ERROR       = 15,
  HEP_NUM_COUNTERS       = 16
};

/* ---------------------------------------------------------------------------
 * Other settings
 * ------------------------------------------------------------------------- */

#define HEP_CPL_TIMEOUT           0x00u
#define HEP_CPL_STATUS            0x08u
#define HEP_RX_CTX_CAP(func)      (HEP_PF_DMA_RX + (func) * 8u)
#define HEP_TX_PORT(func)         (HEP_PF_DMA_TX + (func) * 8u)
#define HEP_PB_CAP(port, func)    (((port) ? HEP_PF_PORT1 : HEP_PF_PORT0) + (func) * 8u)
#define HEP_PB_STATUS(port)       (((port) ? HEP_PF_PORT1 : HEP_PF_PORT0) + 0x400u)

/* ---------------------------------------------------------------------------
 * VF BAR0
 * ------------------------------------------------------------------------- */

#define HEP_VF_ID                 0x0000u
#define HEP_VF_MAILBOX            0x0100u
#define HEP_VF_FLOW               0x0200u
#define HEP_VF_QUEUE              0x0400u
#define HEP_VF_IRQ_MOD            0x0800u
#define HEP_VF_MSIX_TABLE         0x1000u
#define HEP_VF_MSIX_PBA           0x1800u

#endif
