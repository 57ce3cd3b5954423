/* Carrizozo-DIR register block, as seen on APB3. */
#ifndef CZ_REGS_H
#define CZ_REGS_H

#include <stdint.h>

/* Register offsets */
#define CZ_ID                   0x000u
#define CZ_CONFIG               0x004u
#define CZ_CONTROL              0x008u
#define CZ_STATUS               0x00Cu
#define CZ_IRQ_ENABLE           0x010u
#define CZ_IRQ_STATUS           0x014u
#define CZ_ERR_CLEAR            0x018u
#define CZ_RB_NODE              0x01Cu
#define CZ_ERR_INFO             0x020u
#define CZ_ERR_LINE_LO          0x024u
#define CZ_ERR_LINE_HI          0x028u
#define CZ_ERR_CAUSE            0x02Cu
#define CZ_SBE_COUNT            0x030u
#define CZ_UNREACH_LO           0x034u
#define CZ_UNREACH_HI           0x038u
#define CZ_ROUTER_ALIVE_LO      0x040u
#define CZ_ROUTER_ALIVE_HI      0x044u
#define CZ_TILE_LIVE_LO         0x048u
#define CZ_TILE_LIVE_HI         0x04Cu
#define CZ_LINK_FAULT_H_LO      0x050u
#define CZ_LINK_FAULT_H_HI      0x054u
#define CZ_LINK_FAULT_V_LO      0x058u
#define CZ_LINK_FAULT_V_HI      0x05Cu
#define CZ_ERR_PENDING_LO       0x060u
#define CZ_ERR_PENDING_HI       0x064u
#define CZ_UNREACH_PENDING_LO   0x068u
#define CZ_UNREACH_PENDING_HI   0x06Cu
#define CZ_ERR_LOST_LO          0x078u
#define CZ_ERR_LOST_HI          0x07Cu
#define CZ_SOCKET               0x080u
#define CZ_LINK_CTRL            0x084u
#define CZ_LINK_STATUS          0x088u
#define CZ_LINK_ERR             0x08Cu
#define CZ_REMAP_BASE           0x100u
#define CZ_REMAP(i)             (CZ_REMAP_BASE + 4u * (uint32_t)(i))
#define CZ_REMAP_ENTRIES        64u

/* ID */
#define CZ_ID_MINOR_SHIFT       0u
#define CZ_ID_MINOR_MASK        0x000000FFu
#define CZ_ID_MAJOR_SHIFT       8u
#define CZ_ID_MAJOR_MASK        0x0000FF00u
#define CZ_ID_PART_SHIFT        16u
#define CZ_ID_PART_MASK         0xFFFF0000u
#define CZ_ID_PART              0x435Au
#define CZ_ID_RESET             0x435A0100u

/* CONFIG */
#define CZ_CONFIG_MESH_K_SHIFT  0u
#define CZ_CONFIG_MESH_K_MASK   0x0000000Fu
#define CZ_CONFIG_TILES_SHIFT   8u
#define CZ_CONFIG_TILES_MASK    0x00007F00u
#define CZ_CONFIG_FT            (1u << 16)
#define CZ_CONFIG_AMO           (1u << 17)
#define CZ_CONFIG_IOP           (1u << 18)
#define CZ_CONFIG_WAVE          (1u << 19)
#define CZ_CONFIG_SOCK          (1u << 20)
#define CZ_CONFIG_RESET_K8      0x001F4008u  /* default build */

/* CONTROL, write-only */
#define CZ_CONTROL_COMMIT       (1u << 0)
#define CZ_CONTROL_WAVE_START   (1u << 1)

/* STATUS */
#define CZ_STATUS_COMMITTED     (1u << 0)
#define CZ_STATUS_BUSY          (1u << 1)
#define CZ_STATUS_WAVE_DONE     (1u << 2)
#define CZ_STATUS_IRQ           (1u << 3)
#define CZ_STATUS_UNREACH       (1u << 4)
#define CZ_STATUS_ERR_LOST      (1u << 5)
#define CZ_STATUS_SOCK_CFG_ERR  (1u << 6)
#define CZ_STATUS_RESET         0x00000004u

/* Error causes: IRQ_ENABLE, IRQ_STATUS and ERR_CAUSE */
#define CZ_CAUSE_DIR_SBE        (1u << 0)
#define CZ_CAUSE_DIR_DBE        (1u << 1)
#define CZ_CAUSE_UNEXPECTED     (1u << 2)
#define CZ_CAUSE_UNREACHABLE    (1u << 3)
#define CZ_CAUSE_AXI            (1u << 4)
#define CZ_CAUSE_DMA            (1u << 5)
#define CZ_CAUSE_LINK           (1u << 6)
#define CZ_CAUSE_LINE_LOST      (1u << 7)
#define CZ_CAUSE_CONFIG         (1u << 8)
#define CZ_CAUSE_ALL            0x000001FFu

/* ERR_CLEAR, write-only */
#define CZ_ERR_CLEAR_NODE_SHIFT 0u
#define CZ_ERR_CLEAR_NODE_MASK  0x0000003Fu
#define CZ_ERR_CLEAR_ALL        (1u << 8)

/* RB_NODE */
#define CZ_RB_NODE_MASK         0x0000003Fu

/* ERR_INFO */
#define CZ_ERR_INFO_VALID       (1u << 0)
#define CZ_ERR_INFO_LOST        (1u << 1)
#define CZ_ERR_INFO_CODE_SHIFT  4u
#define CZ_ERR_INFO_CODE_MASK   0x000000F0u
#define CZ_ERR_INFO_MSG_SHIFT   8u
#define CZ_ERR_INFO_MSG_MASK    0x00001F00u
#define CZ_ERR_INFO_COUNT_SHIFT 16u
#define CZ_ERR_INFO_COUNT_MASK  0xFFFF0000u

/* Error codes in ERR_INFO.CODE */
#define CZ_ERR_NONE             0u
#define CZ_ERR_DIR_SBE          1u
#define CZ_ERR_DIR_DBE          2u
#define CZ_ERR_UNEXPECTED       3u
#define CZ_ERR_UNREACHABLE      4u
#define CZ_ERR_AXI              5u
#define CZ_ERR_DMA              6u
#define CZ_ERR_LINK             7u
#define CZ_ERR_LINE_LOST        8u
#define CZ_ERR_CONFIG           9u

/* Message types in ERR_INFO.MSG, except for ERR_LINK */
#define CZ_MSG_GETS             0u
#define CZ_MSG_GETM             1u
#define CZ_MSG_UPGRADE          2u
#define CZ_MSG_PUTE             3u
#define CZ_MSG_PUTM             4u
#define CZ_MSG_AMO              5u
#define CZ_MSG_READONCE         6u
#define CZ_MSG_WRITELINE        7u
#define CZ_MSG_WRITEPARTIAL     8u
#define CZ_MSG_FWDGETS          9u
#define CZ_MSG_FWDGETM          10u
#define CZ_MSG_FWDREADONCE      11u
#define CZ_MSG_INV              12u
#define CZ_MSG_RECALL           13u
#define CZ_MSG_MEMREAD          14u
#define CZ_MSG_MEMWRITE         15u
#define CZ_MSG_DATA             16u
#define CZ_MSG_GRANT            17u
#define CZ_MSG_INVACK           18u
#define CZ_MSG_RECALLACK        19u
#define CZ_MSG_RECALLDATA       20u
#define CZ_MSG_COPYBACK         21u
#define CZ_MSG_PUTACK           22u
#define CZ_MSG_UNBLOCK          23u
#define CZ_MSG_MEMWRITEACK      24u
#define CZ_MSG_AMORESULT        25u
#define CZ_MSG_WRITEDONE        26u
#define CZ_MSG_DOWNGRADE        27u
#define CZ_MSG_NOCOPY           28u

/* ERR_INFO.MSG of ERR_LINK: the reason the link went down */
#define CZ_LINK_ERR_TIMEOUT     0u
#define CZ_LINK_ERR_RESTART     1u
#define CZ_LINK_ERR_DOWN        2u
#define CZ_LINK_ERR_RULE        3u
#define CZ_LINK_ERR_MISMATCH    4u

/* ERR_LINE_HI and SBE_COUNT */
#define CZ_ERR_LINE_HI_MASK     0x000003FFu
#define CZ_SBE_COUNT_MASK       0x0000FFFFu

/* SOCKET */
#define CZ_SOCKET_SOCKETS_SHIFT   0u
#define CZ_SOCKET_SOCKETS_MASK    0x00000003u
#define CZ_SOCKET_SOCK_BIT_SHIFT  8u
#define CZ_SOCKET_SOCK_BIT_MASK   0x00003F00u
#define CZ_SOCKET_ID              (1u << 16)
#define CZ_SOCKET_SOCK_BIT_MIN    15u
#define CZ_SOCKET_SOCK_BIT_MAX    47u
#define CZ_SOCKET_RESET_0         0x00002F01u
#define CZ_SOCKET_RESET_1         0x00012F01u

/* LINK_CTRL */
#define CZ_LINK_CTRL_ENABLE       (1u << 0)

/* LINK_STATUS */
#define CZ_LINK_STATUS_STATE_SHIFT       0u
#define CZ_LINK_STATUS_STATE_MASK        0x00000003u
#define CZ_LINK_STATUS_MISMATCH          (1u << 2)
#define CZ_LINK_STATUS_REQ_CREDITS_SHIFT 8u
#define CZ_LINK_STATUS_REQ_CREDITS_MASK  0x0000FF00u
#define CZ_LINK_STATUS_SNP_CREDITS_SHIFT 16u
#define CZ_LINK_STATUS_SNP_CREDITS_MASK  0x00FF0000u
#define CZ_LINK_STATUS_RSP_CREDITS_SHIFT 24u
#define CZ_LINK_STATUS_RSP_CREDITS_MASK  0xFF000000u
#define CZ_LINK_STATE_DOWN               0u
#define CZ_LINK_STATE_CLOSING            1u
#define CZ_LINK_STATE_TRAINING           2u
#define CZ_LINK_STATE_UP                 3u

/* LINK_ERR, any write clears all four counters */
#define CZ_LINK_ERR_DOWNS_SHIFT      0u
#define CZ_LINK_ERR_DOWNS_MASK       0x000000FFu
#define CZ_LINK_ERR_LINK_ERRS_SHIFT  8u
#define CZ_LINK_ERR_LINK_ERRS_MASK   0x0000FF00u
#define CZ_LINK_ERR_ERR_COMPL_SHIFT  16u
#define CZ_LINK_ERR_ERR_COMPL_MASK   0x00FF0000u
#define CZ_LINK_ERR_LOST_SHIFT       24u
#define CZ_LINK_ERR_LOST_MASK        0xFF000000u

/* REMAP[i] */
#define CZ_REMAP_NODE_MASK      0x0000003Fu

/* Nodes and masks by node: LO holds nodes 0-31, HI nodes 32-63 */
#define CZ_NODE(x, y)           ((uint32_t)(y) * 8u + (uint32_t)(x))
#define CZ_NODE_X(n)            ((uint32_t)(n) & 7u)
#define CZ_NODE_Y(n)            (((uint32_t)(n) >> 3) & 7u)
#define CZ_MASK_WORD(n)         ((uint32_t)(n) >> 5)
#define CZ_MASK_BIT(n)          (1u << ((uint32_t)(n) & 31u))

/* Reset value of a LO or HI node mask word on a k by k mesh */
static inline uint32_t cz_real_mask_word(uint32_t k, uint32_t word)
{
    uint32_t value = 0;
    for (uint32_t bit = 0; bit < 32u; bit++) {
        uint32_t node = 32u * word + bit;
        if (CZ_NODE_X(node) < k && CZ_NODE_Y(node) < k) {
            value |= 1u << bit;
        }
    }
    return value;
}

/* Reset value of REMAP[i] on a k by k mesh */
static inline uint32_t cz_remap_reset(uint32_t k, uint32_t index)
{
    uint32_t tile = index % (k * k);
    return CZ_NODE(tile % k, tile / k);
}

#endif
