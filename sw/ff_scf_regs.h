#ifndef FF_SCF_REGS_H
#define FF_SCF_REGS_H

/* register offsets */
#define FF_SCF_ID                         0x000u
#define FF_SCF_BUILD                      0x004u
#define FF_SCF_CTRL                       0x008u
#define FF_SCF_STATUS                     0x00Cu
#define FF_SCF_ABORT                      0x010u
#define FF_SCF_ERR                        0x014u
#define FF_SCF_IRQ_STATUS                 0x018u
#define FF_SCF_IRQ_ENABLE                 0x01Cu
#define FF_SCF_RETRIES                    0x020u
#define FF_SCF_DEADLINE                   0x024u
#define FF_SCF_HYP_COUNT                  0x028u
#define FF_SCF_MODE                       0x02Cu
#define FF_SCF_RING_BASE                  0x030u
#define FF_SCF_RING_SIZE                  0x034u
#define FF_SCF_RING_RD                    0x038u
#define FF_SCF_RING_WR                    0x03Cu
#define FF_SCF_SIZE(i)                    (0x040u + 4u * (unsigned)(i))
#define FF_SCF_RNTI(i)                    (0x060u + 4u * (unsigned)(i))
#define FF_SCF_CAND(i)                    (0x100u + 4u * (unsigned)(i))
#define FF_SCF_RECORD(w)                  (0x200u + 4u * (unsigned)(w))

/* table sizes */
#define FF_SCF_SIZE_COUNT                 4u
#define FF_SCF_RNTI_COUNT                 8u
#define FF_SCF_CAND_COUNT                 64u
#define FF_SCF_RECORD_WORDS               8u
#define FF_SCF_RECORD_BYTES               32u
#define FF_SCF_MAX_HYPOTHESES             64u
#define FF_SCF_MAX_RETRIES                8u

/* ID: "FF" and release 1.1 */
#define FF_SCF_ID_MAGIC_SHIFT             16u
#define FF_SCF_ID_MAGIC_MASK              0xFFFF0000u
#define FF_SCF_ID_MAJOR_SHIFT             8u
#define FF_SCF_ID_MAJOR_MASK              0x0000FF00u
#define FF_SCF_ID_MINOR_SHIFT             0u
#define FF_SCF_ID_MINOR_MASK              0x000000FFu
#define FF_SCF_ID_MAGIC                   0x4646u
#define FF_SCF_ID_RELEASE_MAJOR           1u
#define FF_SCF_ID_RELEASE_MINOR           1u
#define FF_SCF_ID_VALUE                   0x46460101u

/* BUILD */
#define FF_SCF_BUILD_CORES_SHIFT          0u
#define FF_SCF_BUILD_CORES_MASK           0x00000003u
#define FF_SCF_BUILD_SINK_SHIFT           2u
#define FF_SCF_BUILD_SINK_MASK            0x00000004u
#define FF_SCF_BUILD_SINK_FIFO            0u
#define FF_SCF_BUILD_SINK_RING            1u
#define FF_SCF_BUILD_FIFO_RECORDS_SHIFT   8u
#define FF_SCF_BUILD_FIFO_RECORDS_MASK    0x0000FF00u
#define FF_SCF_BUILD_REORDER_SLOTS_SHIFT  16u
#define FF_SCF_BUILD_REORDER_SLOTS_MASK   0x00FF0000u
#define FF_SCF_BUILD_OUTSTANDING_SHIFT    24u
#define FF_SCF_BUILD_OUTSTANDING_MASK     0x0F000000u
#define FF_SCF_BUILD_VALUE_UE             0x00082001u
#define FF_SCF_BUILD_VALUE_UE2            0x02080006u

/* CTRL */
#define FF_SCF_CTRL_ARM_SHIFT             0u
#define FF_SCF_CTRL_ARM_MASK              0x00000001u
#define FF_SCF_CTRL_QUIESCE_SHIFT         1u
#define FF_SCF_CTRL_QUIESCE_MASK          0x00000002u

/* STATUS */
#define FF_SCF_STATUS_ARMED_SHIFT         0u
#define FF_SCF_STATUS_ARMED_MASK          0x00000001u
#define FF_SCF_STATUS_RUNNING_SHIFT       1u
#define FF_SCF_STATUS_RUNNING_MASK        0x00000002u
#define FF_SCF_STATUS_IDLE_SHIFT          2u
#define FF_SCF_STATUS_IDLE_MASK           0x00000004u
#define FF_SCF_STATUS_BANK0_SHIFT         4u
#define FF_SCF_STATUS_BANK0_MASK          0x00000030u
#define FF_SCF_STATUS_BANK1_SHIFT         6u
#define FF_SCF_STATUS_BANK1_MASK          0x000000C0u
#define FF_SCF_STATUS_LAST_OCCASION_SHIFT 8u
#define FF_SCF_STATUS_LAST_OCCASION_MASK  0x0000FF00u
#define FF_SCF_STATUS_FIFO_LEVEL_SHIFT    16u
#define FF_SCF_STATUS_FIFO_LEVEL_MASK     0x003F0000u
#define FF_SCF_STATUS_NEXT_OCCASION_SHIFT 24u
#define FF_SCF_STATUS_NEXT_OCCASION_MASK  0xFF000000u

/* bank states in STATUS */
#define FF_SCF_BANK_FREE                  0u
#define FF_SCF_BANK_FILLING               1u
#define FF_SCF_BANK_FULL                  2u
#define FF_SCF_BANK_OWNED                 3u

/* ABORT */
#define FF_SCF_ABORT_OCCASION_SHIFT       0u
#define FF_SCF_ABORT_OCCASION_MASK        0x000000FFu

/* ERR, write one to clear */
#define FF_SCF_ERR_STREAM_PARTIAL         0x00000001u
#define FF_SCF_ERR_STREAM_OVERFLOW        0x00000002u
#define FF_SCF_ERR_STREAM_MARKER          0x00000004u
#define FF_SCF_ERR_STREAM_STRAY           0x00000008u
#define FF_SCF_ERR_ARM_REFUSED            0x00000010u
#define FF_SCF_ERR_ABORT_IGNORED          0x00000020u
#define FF_SCF_ERR_FIFO_EMPTY             0x00000040u
#define FF_SCF_ERR_RING_ERROR             0x00000080u
#define FF_SCF_ERR_ALL                    0x000000FFu

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define FF_SCF_IRQ_RECORD                 0x00000001u
#define FF_SCF_IRQ_OCC_DONE               0x00000002u
#define FF_SCF_IRQ_ERROR                  0x00000004u
#define FF_SCF_IRQ_ALL                    0x00000007u

/* RETRIES, DEADLINE, HYP_COUNT */
#define FF_SCF_RETRIES_T_SHIFT            0u
#define FF_SCF_RETRIES_T_MASK             0x0000000Fu
#define FF_SCF_DEADLINE_CYCLES_SHIFT      0u
#define FF_SCF_DEADLINE_CYCLES_MASK       0x000FFFFFu
#define FF_SCF_HYP_COUNT_SHIFT            0u
#define FF_SCF_HYP_COUNT_MASK             0x000001FFu

/* MODE, latched per occasion like RETRIES */
#define FF_SCF_MODE_DECODE_SHIFT          0u
#define FF_SCF_MODE_DECODE_MASK           0x00000001u
#define FF_SCF_MODE_DECODE_FLIP           0u
#define FF_SCF_MODE_DECODE_LIST           1u
#define FF_SCF_MODE_LIST_STOP_SHIFT       16u
#define FF_SCF_MODE_LIST_STOP_MASK        0xFFFF0000u
#define FF_SCF_MODE_LIST_STOP_RESET       32u
#define FF_SCF_MODE_LIST_STOP_OFF         0xFFFFu
#define FF_SCF_MODE_RESET                 0x00200000u

/* RING_BASE, RING_SIZE, RING_RD and RING_WR, in ff_scf_ue2 only */
#define FF_SCF_RING_BASE_ADDR_SHIFT       5u
#define FF_SCF_RING_BASE_ADDR_MASK        0xFFFFFFE0u
#define FF_SCF_RING_SIZE_LOG_SHIFT        0u
#define FF_SCF_RING_SIZE_LOG_MASK         0x0000000Fu
#define FF_SCF_RING_SIZE_LOG_MIN          2u
#define FF_SCF_RING_SIZE_LOG_MAX          12u
#define FF_SCF_RING_PTR_SHIFT             0u
#define FF_SCF_RING_PTR_MASK              0x0000FFFFu

/* SIZE i */
#define FF_SCF_SIZE_A_SHIFT               0u
#define FF_SCF_SIZE_A_MASK                0x000000FFu
#define FF_SCF_SIZE_VALID_SHIFT           31u
#define FF_SCF_SIZE_VALID_MASK            0x80000000u
#define FF_SCF_SIZE_A_MIN                 12u
#define FF_SCF_SIZE_A_MAX                 140u

/* RNTI i */
#define FF_SCF_RNTI_VALUE_SHIFT           0u
#define FF_SCF_RNTI_VALUE_MASK            0x0000FFFFu
#define FF_SCF_RNTI_ENABLE_SHIFT          31u
#define FF_SCF_RNTI_ENABLE_MASK           0x80000000u

/* CAND i */
#define FF_SCF_CAND_L_SHIFT               0u
#define FF_SCF_CAND_L_MASK                0x0000001Fu
#define FF_SCF_CAND_START_CCE_SHIFT       8u
#define FF_SCF_CAND_START_CCE_MASK        0x00007F00u
#define FF_SCF_CAND_SIZE_MASK_SHIFT       16u
#define FF_SCF_CAND_SIZE_MASK_MASK        0x000F0000u

/* record word 0 */
#define FF_SCF_REC0_STATUS_SHIFT          0u
#define FF_SCF_REC0_STATUS_MASK           0x0000000Fu
#define FF_SCF_REC0_ATTEMPTS_SHIFT        4u
#define FF_SCF_REC0_ATTEMPTS_MASK         0x000000F0u
#define FF_SCF_REC0_OCCASION_SHIFT        8u
#define FF_SCF_REC0_OCCASION_MASK         0x0000FF00u
#define FF_SCF_REC0_HYPOTHESIS_SHIFT      16u
#define FF_SCF_REC0_HYPOTHESIS_MASK       0x003F0000u
#define FF_SCF_REC0_SIZE_INDEX_SHIFT      22u
#define FF_SCF_REC0_SIZE_INDEX_MASK       0x00C00000u
#define FF_SCF_REC0_RNTI_INDEX_SHIFT      24u
#define FF_SCF_REC0_RNTI_INDEX_MASK       0x07000000u
#define FF_SCF_REC0_L_SHIFT               27u
#define FF_SCF_REC0_L_MASK                0xF8000000u

/* record word 1 */
#define FF_SCF_REC1_START_CCE_SHIFT       0u
#define FF_SCF_REC1_START_CCE_MASK        0x0000007Fu
#define FF_SCF_REC1_UNCHECKED_SHIFT       7u
#define FF_SCF_REC1_UNCHECKED_MASK        0x00000080u
#define FF_SCF_REC1_A_SHIFT               8u
#define FF_SCF_REC1_A_MASK                0x0000FF00u
#define FF_SCF_REC1_STOP_BIT_SHIFT        16u
#define FF_SCF_REC1_STOP_BIT_MASK         0x01FF0000u

/* record word 2 */
#define FF_SCF_REC2_FLIPPED_BIT_SHIFT     0u
#define FF_SCF_REC2_FLIPPED_BIT_MASK      0x000001FFu
#define FF_SCF_REC2_KEPT_HYPOTHESIS_SHIFT 10u
#define FF_SCF_REC2_KEPT_HYPOTHESIS_MASK  0x0000FC00u
#define FF_SCF_REC2_SLOT_SHIFT            16u
#define FF_SCF_REC2_SLOT_MASK             0x00FF0000u
#define FF_SCF_REC2_SYMBOL_SHIFT          24u
#define FF_SCF_REC2_SYMBOL_MASK           0x0F000000u

/* record words 3 to 7: payload bit j in word 3 + j / 32, bit j % 32 */
#define FF_SCF_REC_PAYLOAD_WORD           3u
#define FF_SCF_REC_PAYLOAD_WORD_OF(j)    (FF_SCF_REC_PAYLOAD_WORD + (unsigned)(j) / 32u)
#define FF_SCF_REC_PAYLOAD_BIT_OF(j)     ((unsigned)(j) % 32u)

/* record word 7 above the payload */
#define FF_SCF_REC7_COMPLETION_SHIFT      12u
#define FF_SCF_REC7_COMPLETION_MASK       0xFFFFF000u

/* record status codes */
#define FF_SCF_REC_FOUND                  1u
#define FF_SCF_REC_FAILED                 2u
#define FF_SCF_REC_DEADLINE_SKIPPED       3u
#define FF_SCF_REC_RETRIES_CUT            4u
#define FF_SCF_REC_ABORTED                5u
#define FF_SCF_REC_INVALID                6u
#define FF_SCF_REC_DUPLICATE              7u

#define FF_SCF_FIELD_GET(value, field) \
  (((value) & field##_MASK) >> field##_SHIFT)
#define FF_SCF_FIELD_SET(field, value) \
  (((unsigned)(value) << field##_SHIFT) & field##_MASK)

#endif
