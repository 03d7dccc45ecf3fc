/* =============================================================================
 * dy_imd_regs.h : Deyang-IMD register offsets and fields
 * ============================================================================= */

#ifndef DY_IMD_REGS_H
#define DY_IMD_REGS_H

/* =============================================================================
 * Register offsets
 * ============================================================================= */

#define DY_IMD_ID                                0x000u
#define DY_IMD_VERSION                           0x004u
#define DY_IMD_CTRL                              0x008u
#define DY_IMD_STATUS                            0x00Cu
#define DY_IMD_IRQ_ENABLE                        0x010u
#define DY_IMD_IRQ_STATUS                        0x014u
#define DY_IMD_ERROR_STATUS                      0x018u
#define DY_IMD_ERROR_ADDR_LO                     0x01Cu
#define DY_IMD_JOB_CYCLES                        0x020u
#define DY_IMD_PRED_BUSY                         0x024u
#define DY_IMD_ERROR_ADDR_HI                     0x028u
#define DY_IMD_LUMA_BASE_LO                      0x040u
#define DY_IMD_LUMA_BASE_HI                      0x044u
#define DY_IMD_CB_BASE_LO                        0x048u
#define DY_IMD_CB_BASE_HI                        0x04Cu
#define DY_IMD_CR_BASE_LO                        0x050u
#define DY_IMD_CR_BASE_HI                        0x054u
#define DY_IMD_LUMA_STRIDE                       0x058u
#define DY_IMD_CHROMA_STRIDE                     0x05Cu
#define DY_IMD_PIC_SIZE                          0x060u
#define DY_IMD_TILE_COLS                         0x064u
#define DY_IMD_PIC_QP                            0x068u
#define DY_IMD_QPMAP_BASE_LO                     0x06Cu
#define DY_IMD_QPMAP_BASE_HI                     0x070u
#define DY_IMD_QPMAP_EN                          0x074u
#define DY_IMD_JOB_TAG                           0x078u
#define DY_IMD_TH32                              0x080u
#define DY_IMD_TH16                              0x084u
#define DY_IMD_TH8                               0x088u
#define DY_IMD_W_ZERO                            0x0A0u
#define DY_IMD_W_NZ                              0x0A4u
#define DY_IMD_W_LAST                            0x0A8u
#define DY_IMD_W_MAG1                            0x0ACu
#define DY_IMD_W_MAG2                            0x0B0u
#define DY_IMD_W_MAG3                            0x0B4u
#define DY_IMD_W_MAG4                            0x0B8u
#define DY_IMD_W_MPM0                            0x0BCu
#define DY_IMD_W_MPM12                           0x0C0u
#define DY_IMD_W_REM                             0x0C4u
#define DY_IMD_W_SPLIT                           0x0C8u
#define DY_IMD_W_PART                            0x0CCu
#define DY_IMD_W_CDM                             0x0D0u
#define DY_IMD_W_COTHER                          0x0D4u
#define DY_IMD_LAMBDA(i)                         (0x100u + 8u * (unsigned)(i))
#define DY_IMD_LAMBDA_SATD(i)                    (0x104u + 8u * (unsigned)(i))

#define DY_IMD_NUM_QP_ENTRIES                    52u

/* =============================================================================
 * Fixed values
 * ============================================================================= */

#define DY_IMD_ID_VALUE                          0x4459494Du
#define DY_IMD_VERSION_VALUE                     0x00010000u

/* =============================================================================
 * Fields
 * ============================================================================= */

#define DY_IMD_CTRL_START_SHIFT                  0u
#define DY_IMD_CTRL_START_MASK                   0x00000001u

#define DY_IMD_STATUS_BUSY_SHIFT                 0u
#define DY_IMD_STATUS_BUSY_MASK                  0x00000001u

#define DY_IMD_IRQ_ENABLE_DONE_SHIFT             0u
#define DY_IMD_IRQ_ENABLE_DONE_MASK              0x00000001u
#define DY_IMD_IRQ_ENABLE_ERROR_SHIFT            1u
#define DY_IMD_IRQ_ENABLE_ERROR_MASK             0x00000002u

#define DY_IMD_IRQ_STATUS_DONE_SHIFT             0u
#define DY_IMD_IRQ_STATUS_DONE_MASK              0x00000001u
#define DY_IMD_IRQ_STATUS_ERROR_SHIFT            1u
#define DY_IMD_IRQ_STATUS_ERROR_MASK             0x00000002u

#define DY_IMD_ERROR_STATUS_DESCRIPTOR_SHIFT     0u
#define DY_IMD_ERROR_STATUS_DESCRIPTOR_MASK      0x00000001u
#define DY_IMD_ERROR_STATUS_START_BUSY_SHIFT     1u
#define DY_IMD_ERROR_STATUS_START_BUSY_MASK      0x00000002u
#define DY_IMD_ERROR_STATUS_AXI_RESPONSE_SHIFT   2u
#define DY_IMD_ERROR_STATUS_AXI_RESPONSE_MASK    0x00000004u

#define DY_IMD_ERROR_ADDR_LO_ADDR_SHIFT          0u
#define DY_IMD_ERROR_ADDR_LO_ADDR_MASK           0xFFFFFFFFu

#define DY_IMD_JOB_CYCLES_COUNT_SHIFT            0u
#define DY_IMD_JOB_CYCLES_COUNT_MASK             0xFFFFFFFFu

#define DY_IMD_PRED_BUSY_COUNT_SHIFT             0u
#define DY_IMD_PRED_BUSY_COUNT_MASK              0xFFFFFFFFu

#define DY_IMD_ERROR_ADDR_HI_ADDR_SHIFT          0u
#define DY_IMD_ERROR_ADDR_HI_ADDR_MASK           0x000000FFu

#define DY_IMD_LUMA_BASE_LO_ADDR_SHIFT           0u
#define DY_IMD_LUMA_BASE_LO_ADDR_MASK            0xFFFFFFFFu

#define DY_IMD_LUMA_BASE_HI_ADDR_SHIFT           0u
#define DY_IMD_LUMA_BASE_HI_ADDR_MASK            0x000000FFu

#define DY_IMD_CB_BASE_LO_ADDR_SHIFT             0u
#define DY_IMD_CB_BASE_LO_ADDR_MASK              0xFFFFFFFFu

#define DY_IMD_CB_BASE_HI_ADDR_SHIFT             0u
#define DY_IMD_CB_BASE_HI_ADDR_MASK              0x000000FFu

#define DY_IMD_CR_BASE_LO_ADDR_SHIFT             0u
#define DY_IMD_CR_BASE_LO_ADDR_MASK              0xFFFFFFFFu

#define DY_IMD_CR_BASE_HI_ADDR_SHIFT             0u
#define DY_IMD_CR_BASE_HI_ADDR_MASK              0x000000FFu

#define DY_IMD_LUMA_STRIDE_BYTES_SHIFT           0u
#define DY_IMD_LUMA_STRIDE_BYTES_MASK            0x0000FFFFu

#define DY_IMD_CHROMA_STRIDE_BYTES_SHIFT         0u
#define DY_IMD_CHROMA_STRIDE_BYTES_MASK          0x0000FFFFu

#define DY_IMD_PIC_SIZE_WIDTH_SHIFT              0u
#define DY_IMD_PIC_SIZE_WIDTH_MASK               0x00001FFFu
#define DY_IMD_PIC_SIZE_HEIGHT_SHIFT             16u
#define DY_IMD_PIC_SIZE_HEIGHT_MASK              0x1FFF0000u

#define DY_IMD_TILE_COLS_COUNT_SHIFT             0u
#define DY_IMD_TILE_COLS_COUNT_MASK              0x00000007u

#define DY_IMD_PIC_QP_QP_SHIFT                   0u
#define DY_IMD_PIC_QP_QP_MASK                    0x0000007Fu

#define DY_IMD_QPMAP_BASE_LO_ADDR_SHIFT          0u
#define DY_IMD_QPMAP_BASE_LO_ADDR_MASK           0xFFFFFFFFu

#define DY_IMD_QPMAP_BASE_HI_ADDR_SHIFT          0u
#define DY_IMD_QPMAP_BASE_HI_ADDR_MASK           0x000000FFu

#define DY_IMD_QPMAP_EN_EN_SHIFT                 0u
#define DY_IMD_QPMAP_EN_EN_MASK                  0x00000001u

#define DY_IMD_JOB_TAG_TAG_SHIFT                 0u
#define DY_IMD_JOB_TAG_TAG_MASK                  0x0000000Fu

#define DY_IMD_TH32_VALUE_SHIFT                  0u
#define DY_IMD_TH32_VALUE_MASK                   0xFFFFFFFFu

#define DY_IMD_TH16_VALUE_SHIFT                  0u
#define DY_IMD_TH16_VALUE_MASK                   0xFFFFFFFFu

#define DY_IMD_TH8_VALUE_SHIFT                   0u
#define DY_IMD_TH8_VALUE_MASK                    0xFFFFFFFFu

#define DY_IMD_W_ZERO_BITS_SHIFT                 0u
#define DY_IMD_W_ZERO_BITS_MASK                  0x00000FFFu

#define DY_IMD_W_NZ_BITS_SHIFT                   0u
#define DY_IMD_W_NZ_BITS_MASK                    0x00000FFFu

#define DY_IMD_W_LAST_BITS_SHIFT                 0u
#define DY_IMD_W_LAST_BITS_MASK                  0x00000FFFu

#define DY_IMD_W_MAG1_BITS_SHIFT                 0u
#define DY_IMD_W_MAG1_BITS_MASK                  0x00000FFFu

#define DY_IMD_W_MAG2_BITS_SHIFT                 0u
#define DY_IMD_W_MAG2_BITS_MASK                  0x00000FFFu

#define DY_IMD_W_MAG3_BITS_SHIFT                 0u
#define DY_IMD_W_MAG3_BITS_MASK                  0x00000FFFu

#define DY_IMD_W_MAG4_BITS_SHIFT                 0u
#define DY_IMD_W_MAG4_BITS_MASK                  0x00000FFFu

#define DY_IMD_W_MPM0_BITS_SHIFT                 0u
#define DY_IMD_W_MPM0_BITS_MASK                  0x00000FFFu

#define DY_IMD_W_MPM12_BITS_SHIFT                0u
#define DY_IMD_W_MPM12_BITS_MASK                 0x00000FFFu

#define DY_IMD_W_REM_BITS_SHIFT                  0u
#define DY_IMD_W_REM_BITS_MASK                   0x00000FFFu

#define DY_IMD_W_SPLIT_BITS_SHIFT                0u
#define DY_IMD_W_SPLIT_BITS_MASK                 0x00000FFFu

#define DY_IMD_W_PART_BITS_SHIFT                 0u
#define DY_IMD_W_PART_BITS_MASK                  0x00000FFFu

#define DY_IMD_W_CDM_BITS_SHIFT                  0u
#define DY_IMD_W_CDM_BITS_MASK                   0x00000FFFu

#define DY_IMD_W_COTHER_BITS_SHIFT               0u
#define DY_IMD_W_COTHER_BITS_MASK                0x00000FFFu

#define DY_IMD_LAMBDA_VALUE_SHIFT                0u
#define DY_IMD_LAMBDA_VALUE_MASK                 0x0FFFFFFFu

#define DY_IMD_LAMBDA_SATD_VALUE_SHIFT           0u
#define DY_IMD_LAMBDA_SATD_VALUE_MASK            0x000FFFFFu

#endif /* DY_IMD_REGS_H */
