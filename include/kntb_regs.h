#ifndef KNTB_REGS_H
#define KNTB_REGS_H

#include <stdint.h>

#define KNTB_ID_VALUE 0x4B4E5442u
#define KNTB_VERSION_VALUE 0x00010000u
#define KNTB_NUM_PORTS 4u
#define KNTB_SEGMENTS 256u
#define KNTB_FW_ENTRIES 32u

/* bar0 of one port, also at KNTB_MGMT_PORT_BASE(p) on the management port */
#define KNTB_BAR0_ID 0x0000u
#define KNTB_BAR0_PORT_INFO 0x0004u
#define KNTB_BAR0_PORT_STATUS 0x0008u
#define KNTB_BAR0_ERR_ID 0x000Cu

#define KNTB_PORT_INFO_PORT_MASK 0x0000000Fu
#define KNTB_PORT_INFO_NUM_PORTS_SHIFT 4
#define KNTB_PORT_INFO_FW_ENTRIES_SHIFT 8
#define KNTB_PORT_INFO_SEGMENTS_SHIFT 16

#define KNTB_PORT_STATUS_LOOKUP_LOCKED (1u << 0)
#define KNTB_PORT_STATUS_SCHED_LOCKED (1u << 1)
#define KNTB_PORT_STATUS_ERR_VALID (1u << 8)
#define KNTB_PORT_STATUS_ERR_CODE_SHIFT 12
#define KNTB_PORT_STATUS_ERR_CODE_MASK 0x0000F000u

#define KNTB_BAR0_LOOKUP_PAGE 0x1000u
#define KNTB_SEG_LO(i) (0x1000u + 8u * (uint32_t)(i))
#define KNTB_SEG_HI(i) (0x1004u + 8u * (uint32_t)(i))
#define KNTB_SEG_LO_VALID (1u << 0)
#define KNTB_SEG_LO_PEER_SHIFT 4
#define KNTB_SEG_LO_PEER_MASK 0x00000030u
#define KNTB_SEG_LO_BASE_MASK 0xFFFFF000u

#define KNTB_BAR2_BASE_LO(k) (0x1800u + 8u * (uint32_t)(k))
#define KNTB_BAR2_BASE_HI(k) (0x1804u + 8u * (uint32_t)(k))
#define KNTB_BAR2_BASE_LO_MASK 0xFFF00000u
#define KNTB_BAR2_SLOT_LOG2 0x1820u
#define KNTB_BAR2_WINDOW_ENABLE 0x1824u
#define KNTB_BAR4_SEG_LOG2 0x1828u
#define KNTB_FW_ENABLE 0x1830u
#define KNTB_FW_ENTRY(i) (0x1900u + 4u * (uint32_t)(i))

#define KNTB_FW_ENTRY_ID_MASK 0x0000FFFFu
#define KNTB_FW_ENTRY_BUS_LAST_SHIFT 16
#define KNTB_FW_ENTRY_MODE_SHIFT 24
#define KNTB_FW_MODE_OFF 0u
#define KNTB_FW_MODE_ID 1u
#define KNTB_FW_MODE_BUS 2u

#define KNTB_SCHED_WEIGHT(s) (0x2000u + 4u * (uint32_t)(s))
#define KNTB_SCHED_RATE(s) (0x2010u + 4u * (uint32_t)(s))
#define KNTB_SCHED_DEPTH(s) (0x2020u + 4u * (uint32_t)(s))

#define KNTB_BAR0_MSIX_PAGE 0x3000u
#define KNTB_MSIX_VECTORS 32u
#define KNTB_MSIX_ADDR_LO(v) (0x3000u + 16u * (uint32_t)(v))
#define KNTB_MSIX_ADDR_HI(v) (0x3004u + 16u * (uint32_t)(v))
#define KNTB_MSIX_DATA(v) (0x3008u + 16u * (uint32_t)(v))
#define KNTB_MSIX_CONTROL(v) (0x300Cu + 16u * (uint32_t)(v))
#define KNTB_MSIX_CONTROL_MASK (1u << 0)
#define KNTB_MSIX_PBA_LO 0x3800u
#define KNTB_MSIX_PBA_HI 0x3804u

#define KNTB_BAR0_DOORBELL_PAGE 0x4000u
#define KNTB_MESSAGES 4u
#define KNTB_SCRATCHPADS 8u
#define KNTB_PEER_BLOCK(k) (0x4000u + 0x80u * (uint32_t)(k))
#define KNTB_DB_OUT(k) (KNTB_PEER_BLOCK(k) + 0x00u)
#define KNTB_DB_IN(k) (KNTB_PEER_BLOCK(k) + 0x04u)
#define KNTB_DB_MASK(k) (KNTB_PEER_BLOCK(k) + 0x08u)
#define KNTB_DB_VECTOR(k) (KNTB_PEER_BLOCK(k) + 0x0Cu)
#define KNTB_MSG_STATUS(k) (KNTB_PEER_BLOCK(k) + 0x10u)
#define KNTB_MSG_OUT(k, j) (KNTB_PEER_BLOCK(k) + 0x20u + 4u * (uint32_t)(j))
#define KNTB_MSG_IN(k, j) (KNTB_PEER_BLOCK(k) + 0x30u + 4u * (uint32_t)(j))
#define KNTB_SPAD(k, i) (KNTB_PEER_BLOCK(k) + 0x40u + 4u * (uint32_t)(i))

#define KNTB_DB_VECTOR_BELL_SHIFT 0
#define KNTB_DB_VECTOR_MESSAGE_SHIFT 8
#define KNTB_DB_VECTOR_EMPTY_SHIFT 16
#define KNTB_DB_VECTOR_FIELD_MASK 0x1Fu
#define KNTB_MSG_STATUS_OUT_FULL(j) (1u << (uint32_t)(j))
#define KNTB_MSG_STATUS_IN_FULL(j) (1u << (8u + (uint32_t)(j)))

/* management port */
#define KNTB_MGMT_PORT_BASE(p) (0x10000u * ((uint32_t)(p) + 1u))

#define KNTB_MGMT_ID 0x00000u
#define KNTB_MGMT_VERSION 0x00004u
#define KNTB_MGMT_CAPS 0x00008u
#define KNTB_PARTITION(s) (0x00010u + 4u * (uint32_t)(s))
#define KNTB_IRQ_STATUS 0x00020u
#define KNTB_IRQ_ENABLE 0x00024u
#define KNTB_IRQ_BIT(p, k) (1u << (8u * (uint32_t)(p) + (uint32_t)(k)))

#define KNTB_IRQ_XLATE_MISS 0u
#define KNTB_IRQ_PARTITION 1u
#define KNTB_IRQ_APERTURE 2u
#define KNTB_IRQ_FIREWALL 3u
#define KNTB_IRQ_UNEXPECTED 4u
#define KNTB_IRQ_ECC_UNCORR 5u
#define KNTB_IRQ_TIMEOUT 6u
#define KNTB_IRQ_CONTAINED 7u

#define KNTB_PORT_BLOCK(p) (0x00100u + 0x80u * (uint32_t)(p))
#define KNTB_APERTURE_BASE_LO(p) (KNTB_PORT_BLOCK(p) + 0x00u)
#define KNTB_APERTURE_BASE_HI(p) (KNTB_PORT_BLOCK(p) + 0x04u)
#define KNTB_APERTURE_LIMIT_LO(p) (KNTB_PORT_BLOCK(p) + 0x08u)
#define KNTB_APERTURE_LIMIT_HI(p) (KNTB_PORT_BLOCK(p) + 0x0Cu)
#define KNTB_DEST_CAP(p, d) (KNTB_PORT_BLOCK(p) + 0x10u + 4u * (uint32_t)(d))
#define KNTB_CELL_RESERVE(p, c) (KNTB_PORT_BLOCK(p) + 0x20u + 4u * (uint32_t)(c))
#define KNTB_SPLIT_POOL(p) (KNTB_PORT_BLOCK(p) + 0x2Cu)
#define KNTB_SPLIT_POOL_MAX 172u
#define KNTB_DESC_RESERVE(p, c) (KNTB_PORT_BLOCK(p) + 0x30u + 4u * (uint32_t)(c))
#define KNTB_STALL_WEIGHT(p) (KNTB_PORT_BLOCK(p) + 0x3Cu)
#define KNTB_STALL_THRESHOLD(p) (KNTB_PORT_BLOCK(p) + 0x40u)
#define KNTB_TIMEOUT(p) (KNTB_PORT_BLOCK(p) + 0x44u)
#define KNTB_LOCK(p) (KNTB_PORT_BLOCK(p) + 0x48u)
#define KNTB_LOCK_LOOKUP (1u << 0)
#define KNTB_LOCK_SCHED (1u << 1)
#define KNTB_ERR_STATUS(p) (KNTB_PORT_BLOCK(p) + 0x50u)
#define KNTB_ERR_STATUS_VALID (1u << 0)
#define KNTB_ERR_STATUS_CODE_SHIFT 4
#define KNTB_ERR_STATUS_CODE_MASK 0x000000F0u
#define KNTB_ERR_HDR(p, n) (KNTB_PORT_BLOCK(p) + 0x54u + 4u * (uint32_t)(n))
#define KNTB_CONTAIN_STATUS(p) (KNTB_PORT_BLOCK(p) + 0x70u)
#define KNTB_CONTAIN_STATUS_FENCED (1u << 0)
#define KNTB_CONTAIN_STATUS_BLOCKED (1u << 1)
#define KNTB_CONTAIN_STATUS_PURGE_DONE (1u << 2)
#define KNTB_CONTAIN_STATUS_RELEASE_HELD (1u << 3)
#define KNTB_CONTAIN_STATUS_LINK_DOWN (1u << 8)
#define KNTB_CONTAIN_STATUS_HOT_RESET (1u << 9)
#define KNTB_CONTAIN_STATUS_FLR (1u << 10)
#define KNTB_CONTAIN_STATUS_STALL (1u << 11)
#define KNTB_CONTAIN_RELEASE(p) (KNTB_PORT_BLOCK(p) + 0x74u)
#define KNTB_CONTAIN_RELEASE_RELEASE (1u << 0)
#define KNTB_FENCE_DROPS(p) (KNTB_PORT_BLOCK(p) + 0x78u)
#define KNTB_BLOCK_DROPS(p) (KNTB_PORT_BLOCK(p) + 0x7Cu)

#define KNTB_ERR_COUNT(p, e) (0x01000u + 0x40u * (uint32_t)(p) + 4u * (uint32_t)(e))

#define KNTB_STATUS_BLOCK(p) (0x03000u + 0x40u * (uint32_t)(p))
#define KNTB_TRK_COUNT(p) (KNTB_STATUS_BLOCK(p) + 0x00u)
#define KNTB_TRK_COUNT_ALLOCATED_MASK 0x000001FFu
#define KNTB_TRK_COUNT_QUARANTINE_SHIFT 16
#define KNTB_TRK_COUNT_QUARANTINE_MASK 0x01FF0000u
#define KNTB_PURGE_DROPS(p) (KNTB_STATUS_BLOCK(p) + 0x04u)
#define KNTB_PURGE_DROPS_MSIX_MASK 0x0000FFFFu
#define KNTB_PURGE_DROPS_READ_CPL_SHIFT 16
#define KNTB_PURGE_DROPS_READ_CPL_MASK 0xFFFF0000u
#define KNTB_BAR0_DROPS(p) (KNTB_STATUS_BLOCK(p) + 0x08u)
#define KNTB_ECC_INJECT(p) (KNTB_STATUS_BLOCK(p) + 0x0Cu)
#define KNTB_ECC_INJECT_BIT_A_MASK 0x000003FFu
#define KNTB_ECC_INJECT_BIT_B_SHIFT 16
#define KNTB_ECC_INJECT_BIT_B_MASK 0x03FF0000u
#define KNTB_ECC_INJECT_TWO (1u << 30)
#define KNTB_ECC_INJECT_ARM (1u << 31)
#define KNTB_TRK_UNANSWERED(p) (KNTB_STATUS_BLOCK(p) + 0x10u)

/* bit b of codeword k of a stored cell: data 0..63, hamming check 64..70, parity 71 */
#define KNTB_ECC_CODEWORDS 8u
#define KNTB_ECC_CODEWORD_BITS 72u
#define KNTB_ECC_CHECK_BITS 7u
#define KNTB_ECC_CHECK_BIT(j) (64u + (uint32_t)(j))
#define KNTB_ECC_PARITY_BIT 71u
#define KNTB_ECC_BIT(k, b) (KNTB_ECC_CODEWORD_BITS * (uint32_t)(k) + (uint32_t)(b))

#define KNTB_STATS_BYTES 0u
#define KNTB_STATS_TLPS 1u
#define KNTB_STATS_STALLS 2u
#define KNTB_STATS_LO(s, d, c) \
  (0x02000u + 0x80u * (uint32_t)(s) + 0x20u * (uint32_t)(d) + 8u * (uint32_t)(c))
#define KNTB_STATS_HI(s, d, c) (KNTB_STATS_LO(s, d, c) + 4u)

#define KNTB_CLASS_P 0u
#define KNTB_CLASS_NP 1u
#define KNTB_CLASS_CPL 2u

#define KNTB_ERR_XLATE_MISS 1u
#define KNTB_ERR_PARTITION 2u
#define KNTB_ERR_APERTURE 3u
#define KNTB_ERR_FIREWALL 4u
#define KNTB_ERR_UNEXPECTED 5u
#define KNTB_ERR_UNSUPPORTED 6u
#define KNTB_ERR_MALFORMED 7u
#define KNTB_ERR_ECC_CORR 8u
#define KNTB_ERR_ECC_UNCORR 9u
#define KNTB_ERR_TIMEOUT 10u
#define KNTB_ERR_BAR0_ACCESS 11u
#define KNTB_ERR_RX_OVERFLOW 12u
#define KNTB_ERR_UNAVAILABLE 13u

#endif
