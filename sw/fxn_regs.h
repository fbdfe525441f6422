/* Flaxen-NVMe register map */

#ifndef FXN_REGS_H
#define FXN_REGS_H

#include <stdint.h>

/* Windows on the AXI4-Lite slave */
#define FXN_HOST_BASE            0x00000u
#define FXN_HOST_SIZE            0x04000u
#define FXN_FW_BASE              0x10000u
#define FXN_FW_SIZE              0x10000u

/* Sizes */
#define FXN_NUM_QUEUES           129u
#define FXN_NUM_NAMESPACES       32u
#define FXN_NUM_TENANTS          32u
#define FXN_NUM_SLOTS            512u

/* Host window */
#define FXN_CAP_LO               0x0000u
#define FXN_CAP_HI               0x0004u
#define FXN_VS                   0x0008u
#define FXN_INTMS                0x000Cu
#define FXN_INTMC                0x0010u
#define FXN_CC                   0x0014u
#define FXN_CSTS                 0x001Cu
#define FXN_AQA                  0x0024u
#define FXN_ASQ_LO               0x0028u
#define FXN_ASQ_HI               0x002Cu
#define FXN_ACQ_LO               0x0030u
#define FXN_ACQ_HI               0x0034u
#define FXN_SQ_TAIL_DB(q)        (0x1000u + 8u * (uint32_t)(q))
#define FXN_CQ_HEAD_DB(q)        (0x1004u + 8u * (uint32_t)(q))
#define FXN_MSIX_ADDR_LO(v)      (0x2000u + 16u * (uint32_t)(v))
#define FXN_MSIX_ADDR_HI(v)      (0x2004u + 16u * (uint32_t)(v))
#define FXN_MSIX_DATA(v)         (0x2008u + 16u * (uint32_t)(v))
#define FXN_MSIX_CTRL(v)         (0x200Cu + 16u * (uint32_t)(v))
#define FXN_MSIX_PBA(i)          (0x3000u + 4u * (uint32_t)(i))

/* CC fields */
#define FXN_CC_EN                (1u << 0)
#define FXN_CC_CSS_SHIFT         4u
#define FXN_CC_MPS_SHIFT         7u
#define FXN_CC_AMS_SHIFT         11u
#define FXN_CC_AMS_WRR_URGENT    (1u << FXN_CC_AMS_SHIFT)
#define FXN_CC_SHN_SHIFT         14u
#define FXN_CC_SHN_MASK          (3u << FXN_CC_SHN_SHIFT)
#define FXN_CC_IOSQES_SHIFT      16u
#define FXN_CC_IOCQES_SHIFT      20u

/* CSTS fields */
#define FXN_CSTS_RDY             (1u << 0)
#define FXN_CSTS_CFS             (1u << 1)
#define FXN_CSTS_SHST_SHIFT      2u
#define FXN_CSTS_SHST_MASK       (3u << FXN_CSTS_SHST_SHIFT)
#define FXN_CSTS_SHST_DONE       (2u << FXN_CSTS_SHST_SHIFT)

/* AQA fields */
#define FXN_AQA_ASQS_MASK        0x00000FFFu
#define FXN_AQA_ACQS_SHIFT       16u

#define FXN_MSIX_CTRL_MASK       (1u << 0)

/* Firmware window, offsets from FXN_FW_BASE */
#define FXN_FW_VERSION           0x0000u
#define FXN_FW_CTRL_STATE        0x0004u
#define FXN_FW_EVT_STATUS        0x0008u
#define FXN_FW_IRQ_MASK          0x000Cu
#define FXN_FW_EVT_POP           0x0010u
#define FXN_FW_IO_CFG            0x0014u
#define FXN_FW_ADMIT_WINDOW      0x0018u
#define FXN_FW_READ_CAP          0x001Cu
#define FXN_FW_COAL_TICK         0x0020u
#define FXN_FW_ARB               0x0024u
#define FXN_FW_QCMD_QID          0x0100u
#define FXN_FW_QCMD_SIZE         0x0104u
#define FXN_FW_QCMD_BASE_LO      0x0108u
#define FXN_FW_QCMD_BASE_HI      0x010Cu
#define FXN_FW_QCMD_ATTR         0x0110u
#define FXN_FW_QCMD_OP           0x0114u
#define FXN_FW_QCMD_STATUS       0x0118u
#define FXN_FW_ADM_STATUS        0x0200u
#define FXN_FW_ADM_POP           0x0204u
#define FXN_FW_ADM_CPL_DW0       0x0208u
#define FXN_FW_ADM_CPL_POST      0x020Cu
#define FXN_FW_ADM_SQE(i)        (0x0240u + 4u * (uint32_t)(i))
#define FXN_FW_MOVE_HOST_LO      0x0280u
#define FXN_FW_MOVE_HOST_HI      0x0284u
#define FXN_FW_MOVE_RAM          0x0288u
#define FXN_FW_MOVE_LEN          0x028Cu
#define FXN_FW_MOVE_CTRL         0x0290u
#define FXN_FW_MOVE_STATUS       0x0294u
#define FXN_FW_ADM_DATA(i)       (0x4000u + 4u * (uint32_t)(i))
#define FXN_FW_NS(n)             (0x1000u + 64u * (uint32_t)(n))
#define FXN_FW_TENANT(t)         (0x1800u + 16u * (uint32_t)(t))
#define FXN_FW_VEC_CFG(v)        (0x2000u + 4u * (uint32_t)(v))

/* CTRL_STATE values */
#define FXN_CTRL_NOT_READY       0u
#define FXN_CTRL_READY           1u
#define FXN_CTRL_STOPPING        2u

/* EVT_STATUS and IRQ_MASK bits */
#define FXN_EVT_COUNT_MASK       0x1Fu
#define FXN_EVT_OVERFLOW         (1u << 8)
#define FXN_EVT_ADMIN_WAITING    (1u << 16)
#define FXN_IRQ_EVENTS           (1u << 0)
#define FXN_IRQ_ADMIN            (1u << 1)
#define FXN_IRQ_MOVE             (1u << 2)

/* EVT_POP fields */
#define FXN_EVT_VALID            (1u << 31)
#define FXN_EVT_CODE(w)          (((w) >> 16) & 0xFFu)
#define FXN_EVT_ARG(w)           ((w) & 0xFFFFu)

/* Event codes */
#define FXN_EVT_DB_INVALID_REG   0x01u
#define FXN_EVT_DB_INVALID_VALUE 0x02u
#define FXN_EVT_SQ_FETCH_ERROR   0x03u
#define FXN_EVT_CQ_WRITE_ERROR   0x04u
#define FXN_EVT_QCMD_DONE        0x05u
#define FXN_EVT_SQ_DELETED       0x06u
#define FXN_EVT_CTRL_STOPPED     0x08u
#define FXN_EVT_CTRL_CLEARED     0x09u
#define FXN_EVT_CTRL_READY       0x0Au
#define FXN_EVT_MSIX_WRITE_ERROR 0x0Bu

/* ARB fields */
#define FXN_ARB_AB_MASK          0x7u
#define FXN_ARB_LPW_SHIFT        8u
#define FXN_ARB_MPW_SHIFT        16u
#define FXN_ARB_HPW_SHIFT        24u

/* Queue management */
#define FXN_QCMD_CREATE_SQ       1u
#define FXN_QCMD_CREATE_CQ       2u
#define FXN_QCMD_DELETE_SQ       3u
#define FXN_QCMD_DELETE_CQ       4u
#define FXN_QCMD_ATTR_CQID(c)    ((uint32_t)(c) & 0xFFu)
#define FXN_QCMD_ATTR_TENANT(t)  (((uint32_t)(t) & 0x1Fu) << 8)
#define FXN_QCMD_ATTR_PRIO(p)    (((uint32_t)(p) & 0x3u) << 16)
#define FXN_QCMD_ATTR_IEN        (1u << 18)
#define FXN_QCMD_ATTR_VECTOR(v)  (((uint32_t)(v) & 0xFFu) << 24)
#define FXN_QCMD_BUSY            (1u << 31)
#define FXN_QCMD_STATUS(w)       ((w) & 0xFu)

enum fxn_qcmd_status {
    FXN_QST_OK = 0,
    FXN_QST_INVALID_QID = 1,
    FXN_QST_QUEUE_EXISTS = 2,
    FXN_QST_QUEUE_ABSENT = 3,
    FXN_QST_CQ_IN_USE = 4,
    FXN_QST_INVALID_CQ = 5,
    FXN_QST_INVALID_SIZE = 6,
    FXN_QST_INVALID_BASE = 7,
    FXN_QST_NOT_READY = 8
};

/* Admin mailbox */
#define FXN_ADM_COUNT(w)         ((w) & 0x1Fu)
#define FXN_ADM_SLOT(w)          (((w) >> 16) & 0x1FFu)
#define FXN_ADM_VALID            (1u << 31)
#define FXN_ADM_POST(slot, st)   ((((uint32_t)(slot) & 0x1FFu) << 16) | ((uint32_t)(st) & 0x7FFFu))

/* Admin data RAM and moves. MOVE_RAM bits 5:0 must equal MOVE_HOST bits 5:0 */
#define FXN_ADM_DATA_BYTES       8192u
#define FXN_MOVE_TO_RAM          0u
#define FXN_MOVE_TO_HOST         1u
#define FXN_MOVE_BUSY            (1u << 31)
#define FXN_MOVE_DONE            (1u << 16)
#define FXN_MOVE_RESULT(w)       ((w) & 0x7u)

enum fxn_move_result {
    FXN_MOVE_OK = 0,
    FXN_MOVE_HOST_ERROR = 1,
    FXN_MOVE_RANGE = 2,
    FXN_MOVE_ALIGN = 3
};

/* Namespace entry, offsets from FXN_FW_NS(n) */
#define FXN_NS_CTRL              0x00u
#define FXN_NS_NSZE_LO           0x04u
#define FXN_NS_NSZE_HI           0x08u
#define FXN_NS_ATOMIC            0x0Cu
#define FXN_NS_LOCK              0x10u
#define FXN_NS_READ_PATTERN      0x14u
#define FXN_NS_RATE_CTRL         0x18u
#define FXN_NS_RATE_BW           0x1Cu
#define FXN_NS_RATE_IOPS         0x20u
#define FXN_NS_ATOMIC_PF         0x24u
#define FXN_NS_COPY_RANGE        0x28u
#define FXN_NS_COPY_LENGTH       0x2Cu

#define FXN_NS_VALID             (1u << 0)
#define FXN_NS_EXTENDED          (1u << 1)
#define FXN_NS_LBA4K             (1u << 2)
#define FXN_NS_BOUNDARY_EN       (1u << 3)
#define FXN_NS_PI_TYPE(t)        (((uint32_t)(t) & 0x3u) << 4)
#define FXN_NS_GUARD32           (1u << 6)
#define FXN_NS_DULBE             (1u << 7)
#define FXN_NS_MAM               (1u << 13)
#define FXN_NS_TENANT(t)         (((uint32_t)(t) & 0x1Fu) << 8)
#define FXN_NS_MD_BYTES(m)       (((uint32_t)(m) & 0x7Fu) << 16)
#define FXN_NS_GRANULE_SHIFT(g)  (((uint32_t)(g) & 0x1Fu) << 24)
#define FXN_NS_NABO(o)           ((uint32_t)(o) & 0xFFFFu)
#define FXN_NS_AWUN(a)           (((uint32_t)(a) & 0xFFFFu) << 16)
#define FXN_NS_AWUPF(a)          ((uint32_t)(a) & 0xFFFFu)
#define FXN_NS_ACWU(a)           ((uint32_t)(a) & 0xFFFFu)
#define FXN_NS_BUCKET_BASE(b)    (((uint32_t)(b) & 0x3FFu) << 16)
#define FXN_NS_BUCKET_SHIFT(s)   (((uint32_t)(s) & 0xFu) << 28)
#define FXN_NS_RATE_EN           (1u << 0)
#define FXN_NS_RATE_HARD         (1u << 1)
#define FXN_NS_WRBWR(r)          (((uint32_t)(r) & 0xFFu) << 8)
#define FXN_NS_WRIOPSR(r)        (((uint32_t)(r) & 0xFFu) << 16)

/* Tenant entry, offsets from FXN_FW_TENANT(t) */
#define FXN_TENANT_SLOT_QUOTA    0x0u
#define FXN_TENANT_CREDIT_CAP    0x4u
#define FXN_TENANT_READ_CAP      0x8u
#define FXN_TENANT_MEDIA_CAP     0xCu

/* Vector configuration */
#define FXN_VEC_THRESHOLD(t)     ((uint32_t)(t) & 0xFFu)
#define FXN_VEC_TIME(t)          (((uint32_t)(t) & 0xFFu) << 8)
#define FXN_VEC_COAL_DISABLE     (1u << 16)

/* Media status codes */
#define FXN_MEDIA_OK             0u
#define FXN_MEDIA_WRITE_FAULT    1u
#define FXN_MEDIA_UNRECOVERED    2u
#define FXN_MEDIA_ABORTED        3u
#define FXN_MEDIA_INTERNAL       4u

#endif
