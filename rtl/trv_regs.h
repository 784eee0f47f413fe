/* ==========================================================================
 * trv_regs.h : Torrevieja-RC APB register map
 * ========================================================================== */

#ifndef TRV_REGS_H
#define TRV_REGS_H

#define TRV_NUM_PORTS                 4u

/* ==========================================================================
 * Global block
 * ========================================================================== */
#define TRV_BLOCK_ID                  0x0000u
#define TRV_VERSION                   0x0004u
#define TRV_ECAM_BASE                 0x0010u
#define TRV_COMMIT                    0x0014u
#define TRV_IRQ_STATUS                0x0020u

#define TRV_BLOCK_ID_VALUE            0x54525643u

#define TRV_VERSION_PORTS_MASK        0x000000FFu
#define TRV_VERSION_MINOR_SHIFT       16
#define TRV_VERSION_MINOR_MASK        0x00FF0000u
#define TRV_VERSION_MAJOR_SHIFT       24
#define TRV_VERSION_MAJOR_MASK        0xFF000000u

#define TRV_ECAM_BASE_MASK            0x000FFFFFu
#define TRV_COMMIT_MASK               0x0000000Fu

#define TRV_IRQ_STATUS_ERR(p)         (1u << (p))
#define TRV_IRQ_STATUS_INTX(p, pin)   (1u << (16 + 4 * (p) + (pin)))

/* ==========================================================================
 * Port blocks
 * ========================================================================== */
#define TRV_PORT_BASE(p)              (0x1000u + 0x400u * (p))
#define TRV_PORT_REG(p, offset)       (TRV_PORT_BASE(p) + (offset))

/* Shadow registers, active copy at TRV_ACTIVE(offset) */
#define TRV_BUS                       0x000u
#define TRV_MEM_BASE                  0x004u
#define TRV_MEM_LIMIT                 0x008u
#define TRV_PREF_BASE_LO              0x00Cu
#define TRV_PREF_BASE_HI              0x010u
#define TRV_PREF_LIMIT_LO             0x014u
#define TRV_PREF_LIMIT_HI             0x018u
#define TRV_MSI_BASE_LO               0x01Cu
#define TRV_MSI_BASE_HI               0x020u
#define TRV_MSI_LIMIT_LO              0x024u
#define TRV_MSI_LIMIT_HI              0x028u
#define TRV_COMPLETION_TIMEOUT        0x02Cu
#define TRV_STALL_TIMEOUT             0x030u
#define TRV_PORT_CTRL                 0x034u
#define TRV_TRIG_EN                   0x038u

#define TRV_ACTIVE_OFFSET             0x100u
#define TRV_ACTIVE(offset)            ((offset) + TRV_ACTIVE_OFFSET)

/* Direct registers */
#define TRV_LINK_CTRL                 0x200u
#define TRV_LINK_STATUS               0x204u
#define TRV_ERR_STATUS                0x208u
#define TRV_ERR_INT_EN                0x20Cu
#define TRV_ERR_HDR(n)                (0x210u + 4u * (n))
#define TRV_ERR_SRC_ID                0x220u
#define TRV_CNT_UNEXP_CPL             0x224u
#define TRV_CNT_MSG_OTHER             0x228u
#define TRV_CNT_MALFORMED             0x22Cu
#define TRV_INTX_STATUS               0x230u
#define TRV_INTX_INT_EN               0x234u

/* ==========================================================================
 * Port fields
 * ========================================================================== */

/* BUS */
#define TRV_BUS_SEC_SHIFT             0
#define TRV_BUS_SEC_MASK              0x000000FFu
#define TRV_BUS_SUB_SHIFT             8
#define TRV_BUS_SUB_MASK              0x0000FF00u

/* Window registers hold address bits, right aligned */
#define TRV_MEM_ADDR_SHIFT            20
#define TRV_MEM_MASK                  0x00000FFFu
#define TRV_PREF_ADDR_SHIFT           20
#define TRV_PREF_HI_MASK              0x00000FFFu
#define TRV_MSI_ADDR_SHIFT            12
#define TRV_MSI_HI_MASK               0x000FFFFFu

/* PORT_CTRL */
#define TRV_PORT_CTRL_MPS_SHIFT       0
#define TRV_PORT_CTRL_MPS_MASK        0x00000007u
#define TRV_PORT_CTRL_RCB             (1u << 4)
#define TRV_PORT_CTRL_ERR_MODE        (1u << 8)
#define TRV_PORT_CTRL_RELAXED         (1u << 9)
#define TRV_PORT_CTRL_P2P_EN          (1u << 10)
#define TRV_PORT_CTRL_MEM_EN          (1u << 16)
#define TRV_PORT_CTRL_BME             (1u << 17)

#define TRV_MPS_128                   0u
#define TRV_MPS_256                   1u
#define TRV_MPS_512                   2u

/* TRIG_EN and LINK_STATUS.CAUSE */
#define TRV_TRIG_FATAL                (1u << 0)
#define TRV_TRIG_NONFATAL             (1u << 1)
#define TRV_TRIG_CTO                  (1u << 2)
#define TRV_TRIG_MALFORMED            (1u << 3)
#define TRV_TRIG_TXSTALL              (1u << 4)
#define TRV_TRIG_LINKDOWN             (1u << 5)
#define TRV_TRIG_EN_MASK              0x0000001Fu

/* LINK_CTRL */
#define TRV_LINK_CTRL_EN              (1u << 0)

/* LINK_STATUS */
#define TRV_LINK_STATUS_UP            (1u << 0)
#define TRV_LINK_STATUS_STATE_SHIFT   4
#define TRV_LINK_STATUS_STATE_MASK    0x00000030u
#define TRV_LINK_STATUS_CAUSE_SHIFT   8
#define TRV_LINK_STATUS_CAUSE_MASK    0x00003F00u

#define TRV_STATE_CONTAINED           0u
#define TRV_STATE_RUNNING             1u
#define TRV_STATE_CONTAINING          2u

/* ERR_STATUS and ERR_INT_EN */
#define TRV_ERR_MALFORMED             (1u << 0)
#define TRV_ERR_UNSUP_REQ             (1u << 1)
#define TRV_ERR_UNEXP_CPL             (1u << 2)
#define TRV_ERR_POISONED              (1u << 3)
#define TRV_ERR_BUS_RANGE             (1u << 4)
#define TRV_ERR_P2P_DROP              (1u << 5)
#define TRV_ERR_MSG_OTHER             (1u << 6)
#define TRV_ERR_PME                   (1u << 7)
#define TRV_ERR_ERR_COR               (1u << 8)
#define TRV_ERR_ERR_NONFATAL          (1u << 9)
#define TRV_ERR_ERR_FATAL             (1u << 10)
#define TRV_ERR_CPL_TIMEOUT           (1u << 11)
#define TRV_ERR_BRESP_ERR             (1u << 12)
#define TRV_ERR_RRESP_ERR             (1u << 13)
#define TRV_ERR_TX_STALL              (1u << 14)
#define TRV_ERR_CPL_ERR               (1u << 15)
#define TRV_ERR_CONTAIN               (1u << 16)
#define TRV_ERR_MASK                  0x0001FFFFu

/* ERR_SRC_ID */
#define TRV_ERR_SRC_ID_COR_SHIFT      0
#define TRV_ERR_SRC_ID_COR_MASK       0x0000FFFFu
#define TRV_ERR_SRC_ID_UNCOR_SHIFT    16
#define TRV_ERR_SRC_ID_UNCOR_MASK     0xFFFF0000u

/* Counters */
#define TRV_CNT_MASK                  0x0000FFFFu

/* INTX_STATUS and INTX_INT_EN */
#define TRV_INTX_INTA                 (1u << 0)
#define TRV_INTX_INTB                 (1u << 1)
#define TRV_INTX_INTC                 (1u << 2)
#define TRV_INTX_INTD                 (1u << 3)
#define TRV_INTX_MASK                 0x0000000Fu

/* ==========================================================================
 * Reset values
 * ========================================================================== */
#define TRV_RESET_MEM_BASE            0x00000FFFu
#define TRV_RESET_PREF_BASE_LO        0xFFFFFFFFu
#define TRV_RESET_PREF_BASE_HI        0x00000FFFu
#define TRV_RESET_MSI_BASE_LO         0xFFFFFFFFu
#define TRV_RESET_MSI_BASE_HI         0x000FFFFFu
#define TRV_RESET_COMPLETION_TIMEOUT  0x00100000u
#define TRV_RESET_STALL_TIMEOUT       0x00100000u

#endif
