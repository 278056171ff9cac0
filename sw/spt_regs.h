#ifndef SPT_REGS_H
#define SPT_REGS_H

/* pages */
#define SPT_GLOBAL_BASE              0x0000u
#define SPT_TENANT_BASE(t)           (0x1000u * ((t) + 1u))
#define SPT_TENANT_COUNT             4u

/* global page */
#define SPT_ID                       0x000u
#define SPT_ID_RESET                 0x5350544Du

#define SPT_BUILD                    0x004u
#define SPT_BUILD_REDUCED_MASK       0x00000001u
#define SPT_BUILD_REDUCED_SHIFT      0u
#define SPT_BUILD_ENGINES_MASK       0x0000FF00u
#define SPT_BUILD_ENGINES_SHIFT      8u
#define SPT_BUILD_CONTEXTS_MASK      0x00FF0000u
#define SPT_BUILD_CONTEXTS_SHIFT     16u
#define SPT_BUILD_ARRAY_RESET        0x00081000u
#define SPT_BUILD_REDUCED_RESET      0x00081001u

#define SPT_TENANT_EN                0x008u
#define SPT_TENANT_EN_MASK           0x0000000Fu
#define SPT_TENANT_EN_RESET          0x00000000u

#define SPT_TENANT_RST               0x00Cu
#define SPT_TENANT_RST_MASK          0x0000000Fu
#define SPT_TENANT_RST_RESET         0x00000000u

#define SPT_QUANTUM                  0x010u
#define SPT_QUANTUM_MASK             0x0000FFFFu
#define SPT_QUANTUM_RESET            1024u

#define SPT_LEND_LIMIT               0x014u
#define SPT_LEND_LIMIT_MASK          0x000FFFFFu
#define SPT_LEND_LIMIT_RESET         512u

#define SPT_CYCLES                   0x018u
#define SPT_CYCLES_RESET             0x00000000u

#define SPT_FAULT_LOG                0x01Cu
#define SPT_FAULT_LOG_RESET          0x00000000u
#define SPT_FAULT_LOG_VALID_MASK     0x80000000u
#define SPT_FAULT_LOG_VALID_SHIFT    31u
#define SPT_FAULT_LOG_CODE_MASK      0x0F000000u
#define SPT_FAULT_LOG_CODE_SHIFT     24u
#define SPT_FAULT_LOG_TENANT_MASK    0x00030000u
#define SPT_FAULT_LOG_TENANT_SHIFT   16u
#define SPT_FAULT_LOG_TAG_MASK       0x000000FFu
#define SPT_FAULT_LOG_TAG_SHIFT      0u
#define SPT_FAULT_LOG_DEPTH          16u

#define SPT_FAULT_LOG_STATUS         0x020u
#define SPT_FAULT_LOG_STATUS_RESET   0x00000000u
#define SPT_FAULT_LOG_STATUS_COUNT_MASK  0x0000001Fu
#define SPT_FAULT_LOG_STATUS_COUNT_SHIFT 0u
#define SPT_FAULT_LOG_STATUS_LOST_MASK   0x00000100u
#define SPT_FAULT_LOG_STATUS_LOST_SHIFT  8u

#define SPT_WEIGHT(t)                (0x030u + 4u * (t))
#define SPT_WEIGHT_MASK              0x0000000Fu
#define SPT_WEIGHT_RESET             1u

#define SPT_CTX_QUOTA(t)             (0x040u + 4u * (t))
#define SPT_CTX_QUOTA_MASK           0x000000FFu
#define SPT_CTX_QUOTA_RESET          32u

#define SPT_BUDGET_CAP(t)            (0x050u + 4u * (t))
#define SPT_BUDGET_CAP_MASK          0x000FFFFFu
#define SPT_BUDGET_CAP_RESET         0x000FFFFFu

#define SPT_CLIP(t)                  (0x060u + 4u * (t))
#define SPT_CLIP_MASK                0x0000007Fu
#define SPT_CLIP_RESET               64u

#define SPT_RTS_THR(t)               (0x070u + 4u * (t))
#define SPT_RTS_THR_MASK             0x0000007Fu
#define SPT_RTS_THR_RESET            8u

/* tenant page */
#define SPT_DESC_ELEMS               0x000u
#define SPT_DESC_ELEMS_MASK          0x0000FFFFu
#define SPT_DESC_ELEMS_RESET         0u

#define SPT_DESC_GROUP               0x004u
#define SPT_DESC_GROUP_MASK          0x0000FFFFu
#define SPT_DESC_GROUP_RESET         0u

#define SPT_DESC_LAYERS              0x008u
#define SPT_DESC_LAYERS_MASK         0x0000000Fu
#define SPT_DESC_LAYERS_RESET        0u

#define SPT_DESC_QAM                 0x00Cu
#define SPT_DESC_QAM_MASK            0x0000FFFFu
#define SPT_DESC_QAM_RESET           0u
#define SPT_DESC_QAM_SHIFT(l)        (2u * (l))
#define SPT_DESC_QAM_LAYER_MASK(l)   (0x3u << SPT_DESC_QAM_SHIFT(l))
#define SPT_QAM_QPSK                 0u
#define SPT_QAM_16                   1u
#define SPT_QAM_64                   2u
#define SPT_QAM_256                  3u

#define SPT_DESC_NVAR                0x010u
#define SPT_DESC_NVAR_MASK           0x0FFFFFFFu
#define SPT_DESC_NVAR_RESET          0u

#define SPT_DESC_LIST                0x014u
#define SPT_DESC_LIST_MASK           0x0000001Fu
#define SPT_DESC_LIST_RESET          0u

#define SPT_DESC_SPARSE              0x018u
#define SPT_DESC_SPARSE_MASK         0x0000001Fu
#define SPT_DESC_SPARSE_RESET        0u

#define SPT_DESC_BUDGET              0x01Cu
#define SPT_DESC_BUDGET_MASK         0x000FFFFFu
#define SPT_DESC_BUDGET_RESET        0u

#define SPT_SUBMIT                   0x020u

#define SPT_NEXT_TAG                 0x024u
#define SPT_NEXT_TAG_MASK            0x000000FFu
#define SPT_NEXT_TAG_RESET           0u

#define SPT_QUEUE                    0x028u
#define SPT_QUEUE_RESET              0u
#define SPT_QUEUE_COUNT_MASK         0x0000007Fu
#define SPT_QUEUE_COUNT_SHIFT        0u
#define SPT_QUEUE_FULL_MASK          0x00000100u
#define SPT_QUEUE_FULL_SHIFT         8u
#define SPT_QUEUE_DEPTH              64u

#define SPT_DONE_COUNT               0x02Cu
#define SPT_DONE_COUNT_RESET         0u

#define SPT_LAST_DONE                0x030u
#define SPT_LAST_DONE_RESET          0u
#define SPT_LAST_DONE_VALID_MASK     0x80000000u
#define SPT_LAST_DONE_VALID_SHIFT    31u
#define SPT_LAST_DONE_FAULT_MASK     0x00000F00u
#define SPT_LAST_DONE_FAULT_SHIFT    8u
#define SPT_LAST_DONE_TAG_MASK       0x000000FFu
#define SPT_LAST_DONE_TAG_SHIFT      0u

#define SPT_LAST_FAULT               0x034u
#define SPT_LAST_FAULT_RESET         0u
#define SPT_LAST_FAULT_VALID_MASK    0x80000000u
#define SPT_LAST_FAULT_VALID_SHIFT   31u
#define SPT_LAST_FAULT_CODE_MASK     0x00000F00u
#define SPT_LAST_FAULT_CODE_SHIFT    8u
#define SPT_LAST_FAULT_TAG_MASK      0x000000FFu
#define SPT_LAST_FAULT_TAG_SHIFT     0u

#define SPT_CTX_HELD                 0x038u
#define SPT_CTX_HELD_MASK            0x000000FFu
#define SPT_CTX_HELD_RESET           0u

#define SPT_DESC_FLAGS               0x03Cu
#define SPT_DESC_FLAGS_MASK          0x00000001u
#define SPT_DESC_FLAGS_RESET         0u
#define SPT_DESC_FLAGS_APRI_MASK     0x00000001u
#define SPT_DESC_FLAGS_APRI_SHIFT    0u

#define SPT_IRQ_STATUS               0x040u
#define SPT_IRQ_STATUS_RESET         0u
#define SPT_IRQ_ENABLE               0x044u
#define SPT_IRQ_ENABLE_RESET         0u
#define SPT_IRQ_DONE_MASK            0x00000001u
#define SPT_IRQ_FAULT_MASK           0x00000002u

#define SPT_ELEMS_IN                 0x050u
#define SPT_ELEMS_OUT                0x054u
#define SPT_NODES                    0x058u
#define SPT_EXHAUSTED                0x05Cu
#define SPT_FAULTS                   0x060u
#define SPT_DROPPED                  0x064u
#define SPT_REFUSED                  0x068u
#define SPT_APRI_IN                  0x06Cu
#define SPT_APRI_DROPPED             0x070u
#define SPT_COUNTER_RESET            0u

/* job fault codes */
#define SPT_FAULT_NONE               0u
#define SPT_FAULT_ELEMS              1u
#define SPT_FAULT_LAYERS             2u
#define SPT_FAULT_GROUP              3u
#define SPT_FAULT_NVAR               4u
#define SPT_FAULT_LIST               5u
#define SPT_FAULT_SPARSE             6u
#define SPT_FAULT_BUDGET             7u
#define SPT_FAULT_EARLY_LAST         8u
#define SPT_FAULT_LATE_LAST          9u
#define SPT_FAULT_OVERRUN            10u
#define SPT_FAULT_CUT                11u
#define SPT_FAULT_FORMAT             12u

#endif
