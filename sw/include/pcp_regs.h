#ifndef PCP_REGS_H
#define PCP_REGS_H

/* bus */
#define PCP_APB_ADDR_W 18u
#define PCP_APB_DATA_W 32u

/* identification and time */
#define PCP_REG_ID                0x00000u
#define PCP_REG_BUILD             0x00004u
#define PCP_REG_TIME_STEP         0x00010u
#define PCP_REG_LOCAL_TIME_LO     0x00014u
#define PCP_REG_LOCAL_TIME_HI     0x00018u

/* commits and epochs */
#define PCP_REG_COMMIT            0x00020u
#define PCP_REG_COMMIT_STATUS     0x00024u
#define PCP_REG_COMMIT_TIME_LO    0x00028u
#define PCP_REG_COMMIT_TIME_HI    0x0002Cu
#define PCP_REG_EPOCH             0x00030u
#define PCP_REG_COMMIT_GUARD      0x00034u

/* interrupts */
#define PCP_REG_IRQ_STATUS        0x00040u
#define PCP_REG_IRQ_ENABLE        0x00044u
#define PCP_REG_LATE_COMMIT       0x00048u

/* time-mark class, shadow copy */
#define PCP_REG_WINDOW            0x00100u
#define PCP_REG_DELAY             0x00104u
#define PCP_REG_POLICY            0x00108u
#define PCP_REG_ENERGY_WINDOW     0x0010Cu
#define PCP_REG_STALE_TIMEOUT     0x00110u
#define PCP_REG_TS_RANGE          0x00114u
#define PCP_REG_CAL_CTRL          0x00118u
#define PCP_REG_FOV_MASK_BASE     0x00140u
#define PCP_FOV_MASK_STRIDE       4u
#define PCP_REG_FOV_MASK(row)     (PCP_REG_FOV_MASK_BASE + PCP_FOV_MASK_STRIDE * (row))

/* r-wave class, shadow copy */
#define PCP_REG_BEAT_SOURCE       0x00300u
#define PCP_REG_TRIGGER_LATENCY   0x00304u
#define PCP_REG_GATE_DELAY        0x00308u
#define PCP_REG_GATE_COUNT        0x0030Cu
#define PCP_REG_BAND_MODE         0x00310u
#define PCP_REG_RR_LOW            0x00314u
#define PCP_REG_RR_HIGH           0x00318u
#define PCP_REG_RR_NOMINAL        0x0031Cu
#define PCP_REG_MISSED_LIMIT      0x00320u
#define PCP_REG_DETECT_LATENCY    0x00324u
#define PCP_REG_BAND_PERCENT      0x00328u
#define PCP_REG_REFRACTORY        0x0032Cu
#define PCP_REG_DETECT_THRESHOLD  0x00330u
#define PCP_REG_DETECT_ADAPT      0x00334u
#define PCP_REG_LEARN_THRESHOLD   0x00338u
#define PCP_REG_LEADOFF_LEVEL     0x0033Cu
#define PCP_REG_LEADOFF_TIME      0x00340u
#define PCP_REG_LEADOFF_RECOVER   0x00344u

/* the active copy of a class register, read only */
#define PCP_ACTIVE_OFFSET         0x00100u
#define PCP_REG_ACTIVE(reg)       ((reg) + PCP_ACTIVE_OFFSET)

/* host interface */
#define PCP_REG_DMA_CTRL          0x00500u
#define PCP_REG_DMA_STATUS        0x00504u
#define PCP_REG_RING_BASE_LO      0x00508u
#define PCP_REG_RING_BASE_HI      0x0050Cu
#define PCP_REG_RING_SIZE         0x00510u
#define PCP_REG_WR_PTR            0x00514u
#define PCP_REG_RD_PTR            0x00518u
#define PCP_REG_WATERMARK         0x0051Cu
#define PCP_REG_FLUSH_TIMEOUT     0x00520u
#define PCP_REG_FILL              0x00524u
#define PCP_REG_SPI_DIV           0x00540u
#define PCP_REG_ECG_CTRL          0x00544u
#define PCP_REG_ECG_STATUS        0x00548u
#define PCP_REG_FIT_PERIOD_LO     0x00550u
#define PCP_REG_FIT_PERIOD_HI     0x00554u
#define PCP_REG_FIT_TIME_LO       0x00558u
#define PCP_REG_FIT_TIME_HI       0x0055Cu
#define PCP_REG_FIT_INDEX         0x00560u

/* sector counters */
#define PCP_REG_SECTOR_COUNT_BASE    0x00600u
#define PCP_SECTOR_COUNT_STRIDE      32u
#define PCP_SECTOR_COUNTS            7u
#define PCP_SECTOR_COUNT_INVALID     0u
#define PCP_SECTOR_COUNT_RANGE       1u
#define PCP_SECTOR_COUNT_LATE        2u
#define PCP_SECTOR_COUNT_STALE_LATE  3u
#define PCP_SECTOR_COUNT_FILTERED    4u
#define PCP_SECTOR_COUNT_SINGLES     5u
#define PCP_SECTOR_COUNT_FORCED      6u
#define PCP_REG_SECTOR_COUNT(sector, counter) \
  (PCP_REG_SECTOR_COUNT_BASE + PCP_SECTOR_COUNT_STRIDE * (sector) + 4u * (counter))

/* coincidence counters */
#define PCP_REG_COINC_COUNT_BASE     0x00800u
#define PCP_COINC_COUNTS             5u
#define PCP_COINC_COUNT_WINDOW_FULL  0u
#define PCP_COINC_COUNT_DELAY_FULL   1u
#define PCP_COINC_COUNT_HOLD_CLOSED  2u
#define PCP_COINC_COUNT_PROMPTS      3u
#define PCP_COINC_COUNT_DELAYEDS     4u
#define PCP_REG_COINC_COUNT(counter) (PCP_REG_COINC_COUNT_BASE + 4u * (counter))

/* beat counters */
#define PCP_REG_BEAT_COUNT_BASE           0x00840u
#define PCP_BEAT_COUNTS                   11u
#define PCP_BEAT_COUNT_LATE_RWAVE         0u
#define PCP_BEAT_COUNT_RWAVE_DROPPED      1u
#define PCP_BEAT_COUNT_NOBEAT_PROMPTS     2u
#define PCP_BEAT_COUNT_NOBEAT_DELAYEDS    3u
#define PCP_BEAT_COUNT_OVERTIME_PROMPTS   4u
#define PCP_BEAT_COUNT_OVERTIME_DELAYEDS  5u
#define PCP_BEAT_COUNT_BEATS              6u
#define PCP_BEAT_COUNT_ACCEPTED           7u
#define PCP_BEAT_COUNT_REJECTED           8u
#define PCP_BEAT_COUNT_MISSED             9u
#define PCP_BEAT_COUNT_LEADOFF            10u
#define PCP_REG_BEAT_COUNT(counter)       (PCP_REG_BEAT_COUNT_BASE + 4u * (counter))

/* output counters */
#define PCP_REG_OUTPUT_COUNT_BASE         0x00880u
#define PCP_OUTPUT_COUNTS                 6u
#define PCP_OUTPUT_COUNT_PROMPTS          0u
#define PCP_OUTPUT_COUNT_DELAYEDS         1u
#define PCP_OUTPUT_COUNT_DROP_PROMPTS     2u
#define PCP_OUTPUT_COUNT_DROP_DELAYEDS    3u
#define PCP_OUTPUT_COUNT_DROP_OTHER       4u
#define PCP_OUTPUT_COUNT_WORDS            5u
#define PCP_REG_OUTPUT_COUNT(counter)     (PCP_REG_OUTPUT_COUNT_BASE + 4u * (counter))

/* gate counters */
#define PCP_REG_ECG_COUNT_BASE            0x008C0u
#define PCP_ECG_COUNTS                    7u
#define PCP_ECG_COUNT_SAMPLES             0u
#define PCP_ECG_COUNT_MISSING             1u
#define PCP_ECG_COUNT_OVERRUN             2u
#define PCP_ECG_COUNT_LEADOFF             3u
#define PCP_ECG_COUNT_RWAVES              4u
#define PCP_ECG_COUNT_REFRACTORY          5u
#define PCP_ECG_COUNT_RELEARN             6u

#define PCP_REG_GATE_COUNT_BASE           0x00A00u
#define PCP_GATE_COUNT_STRIDE             16u
#define PCP_GATE_COUNTS                   4u
#define PCP_GATE_COUNT_ACC_PROMPTS        0u
#define PCP_GATE_COUNT_ACC_DELAYEDS       1u
#define PCP_GATE_COUNT_REJ_PROMPTS        2u
#define PCP_GATE_COUNT_REJ_DELAYEDS       3u
#define PCP_REG_GATE_COUNTER(gate, counter) \
  (PCP_REG_GATE_COUNT_BASE + PCP_GATE_COUNT_STRIDE * (gate) + 4u * (counter))

/* crystal tables */
#define PCP_REG_TABLE_BASE                0x10000u
#define PCP_TABLE_SECTOR_STRIDE           0x02000u
#define PCP_REG_TABLE(sector, crystal) \
  (PCP_REG_TABLE_BASE + PCP_TABLE_SECTOR_STRIDE * (sector) + 4u * (crystal))
#define PCP_TABLE_OFFSET_SHIFT            0u
#define PCP_TABLE_OFFSET_MASK             0x00000FFFu
#define PCP_TABLE_GAIN_SHIFT              12u
#define PCP_TABLE_GAIN_MASK               0x00FFF000u

/* COMMIT and COMMIT_STATUS */
#define PCP_COMMIT_TIME_MARK_BIT          0u
#define PCP_COMMIT_RWAVE_BIT              1u
#define PCP_COMMIT_TIME_MARK              (1u << PCP_COMMIT_TIME_MARK_BIT)
#define PCP_COMMIT_RWAVE                  (1u << PCP_COMMIT_RWAVE_BIT)

/* IRQ_STATUS and IRQ_ENABLE */
#define PCP_IRQ_WATERMARK_BIT             0u
#define PCP_IRQ_DMA_ERROR_BIT             1u
#define PCP_IRQ_LATE_COMMIT_BIT           2u
#define PCP_IRQ_COMMIT_REFUSED_BIT        3u
#define PCP_IRQ_TM_APPLIED_BIT            4u
#define PCP_IRQ_R_APPLIED_BIT             5u
#define PCP_IRQ_LEAD_OFF_BIT              6u
#define PCP_IRQ_BITS                      7u
#define PCP_IRQ_WATERMARK                 (1u << PCP_IRQ_WATERMARK_BIT)
#define PCP_IRQ_DMA_ERROR                 (1u << PCP_IRQ_DMA_ERROR_BIT)
#define PCP_IRQ_LATE_COMMIT               (1u << PCP_IRQ_LATE_COMMIT_BIT)
#define PCP_IRQ_COMMIT_REFUSED            (1u << PCP_IRQ_COMMIT_REFUSED_BIT)
#define PCP_IRQ_TM_APPLIED                (1u << PCP_IRQ_TM_APPLIED_BIT)
#define PCP_IRQ_R_APPLIED                 (1u << PCP_IRQ_R_APPLIED_BIT)
#define PCP_IRQ_LEAD_OFF                  (1u << PCP_IRQ_LEAD_OFF_BIT)

/* CAL_CTRL */
#define PCP_CAL_ENABLE_BIT                0u
#define PCP_CAL_BANK_BIT                  1u
#define PCP_CAL_ENABLE                    (1u << PCP_CAL_ENABLE_BIT)
#define PCP_CAL_BANK                      (1u << PCP_CAL_BANK_BIT)

/* ENERGY_WINDOW */
#define PCP_ENERGY_LOW_SHIFT              0u
#define PCP_ENERGY_LOW_MASK               0x00000FFFu
#define PCP_ENERGY_HIGH_SHIFT             16u
#define PCP_ENERGY_HIGH_MASK              0x0FFF0000u

/* POLICY */
#define PCP_POLICY_DISCARD                0u
#define PCP_POLICY_ALL                    1u
#define PCP_POLICY_BEST                   2u

/* coarse cardiac fields */
#define PCP_COARSE_MASK                   0x00FFFFFFu

/* BUILD */
#define PCP_BUILD_SECTORS_SHIFT           0u
#define PCP_BUILD_SECTORS_MASK            0x0000001Fu
#define PCP_BUILD_LOG2_CRYSTALS_SHIFT     8u
#define PCP_BUILD_LOG2_CRYSTALS_MASK      0x0000FF00u
#define PCP_BUILD_MAX_GATES_SHIFT         16u
#define PCP_BUILD_MAX_GATES_MASK          0x00FF0000u

/* DMA_CTRL and DMA_STATUS */
#define PCP_DMA_ENABLE_BIT                0u
#define PCP_DMA_RESTART_BIT               1u
#define PCP_DMA_STATUS_ERROR_BIT          0u
#define PCP_DMA_STATUS_IDLE_BIT           1u
#define PCP_DMA_ENABLE                    (1u << PCP_DMA_ENABLE_BIT)
#define PCP_DMA_RESTART                   (1u << PCP_DMA_RESTART_BIT)
#define PCP_DMA_STATUS_ERROR              (1u << PCP_DMA_STATUS_ERROR_BIT)
#define PCP_DMA_STATUS_IDLE               (1u << PCP_DMA_STATUS_IDLE_BIT)

/* ECG_CTRL and ECG_STATUS */
#define PCP_ECG_ENABLE_BIT                0u
#define PCP_ECG_ENABLE                    (1u << PCP_ECG_ENABLE_BIT)
#define PCP_ECG_STATUS_LEAD_OFF_BIT       0u
#define PCP_ECG_STATUS_FIT_VALID_BIT      1u
#define PCP_ECG_STATUS_TEMPLATE_BIT       2u
#define PCP_ECG_STATUS_IDLE_BIT           3u
#define PCP_ECG_STATUS_LEAD_OFF           (1u << PCP_ECG_STATUS_LEAD_OFF_BIT)
#define PCP_ECG_STATUS_FIT_VALID          (1u << PCP_ECG_STATUS_FIT_VALID_BIT)
#define PCP_ECG_STATUS_TEMPLATE           (1u << PCP_ECG_STATUS_TEMPLATE_BIT)
#define PCP_ECG_STATUS_IDLE               (1u << PCP_ECG_STATUS_IDLE_BIT)

/* BAND_PERCENT */
#define PCP_BAND_BELOW_LSB                0u
#define PCP_BAND_ABOVE_LSB                8u
#define PCP_BAND_BELOW_MASK               0x000000FFu
#define PCP_BAND_ABOVE_MASK               0x0000FF00u

/* reset values */
#define PCP_ID_VALUE                      0x50435031u
#define PCP_TIME_STEP_RESET               0x0F424000u
#define PCP_COMMIT_GUARD_RESET            2500000u
#define PCP_WINDOW_RESET                  1000u
#define PCP_DELAY_RESET                   25000u
#define PCP_POLICY_RESET                  1u
#define PCP_ENERGY_WINDOW_RESET           0x0FFF0000u
#define PCP_STALE_TIMEOUT_RESET           65536u
#define PCP_STALE_TIMEOUT_MIN             64u
#define PCP_TS_RANGE_RESET                0xFFFFFFFFu
#define PCP_CAL_CTRL_RESET                0u
#define PCP_BEAT_SOURCE_RESET             0u
#define PCP_TRIGGER_LATENCY_RESET         0u
#define PCP_GATE_DELAY_RESET              762939u
#define PCP_GATE_COUNT_RESET              8u
#define PCP_BAND_MODE_RESET               0u
#define PCP_RR_LOW_RESET                  1525879u
#define PCP_RR_HIGH_RESET                 5722046u
#define PCP_RR_NOMINAL_RESET              3814697u
#define PCP_MISSED_LIMIT_RESET            7629395u
#define PCP_DETECT_LATENCY_RESET          610352u
#define PCP_BAND_PERCENT_RESET            20u
#define PCP_REFRACTORY_RESET              762939u
#define PCP_DETECT_THRESHOLD_RESET        0x00008000u
#define PCP_DETECT_ADAPT_RESET            160u
#define PCP_LEARN_THRESHOLD_RESET         128u
#define PCP_LEADOFF_LEVEL_RESET           65536u
#define PCP_LEADOFF_TIME_RESET            200u
#define PCP_LEADOFF_RECOVER_RESET         1000u
#define PCP_FLUSH_TIMEOUT_RESET           1024u
#define PCP_SPI_DIV_RESET                 16u
#define PCP_SPI_DIV_MAX                   255u
#define PCP_ECG_STATUS_RESET              0x00000008u
#define PCP_DMA_STATUS_RESET              0x00000002u
/* FOV_MASK row i resets to the bits j > i */
#define PCP_FOV_ROW_RESET(row)            ((0xFFFEu << (row)) & 0xFFFFu)

/* list-mode word types, in bits [63:60] */
#define PCP_WORD_TYPE_SHIFT               60u
#define PCP_WORD_NULL                     0u
#define PCP_WORD_PROMPT                   1u
#define PCP_WORD_DELAYED                  2u
#define PCP_WORD_TIME_MARK                3u
#define PCP_WORD_RWAVE                    4u
#define PCP_WORD_VERDICT                  5u
#define PCP_WORD_EPOCH                    6u
#define PCP_WORD_EPOCH_COUNTS             7u
#define PCP_WORD_STALE                    8u
#define PCP_WORD_RECOVER                  9u
#define PCP_WORD_LOSS                     10u

/* loss causes of LOSS words */
#define PCP_LOSS_INVALID_ID               0u
#define PCP_LOSS_RANGE                    1u
#define PCP_LOSS_LATE                     2u
#define PCP_LOSS_STALE_LATE               3u
#define PCP_LOSS_WINDOW_FULL              4u
#define PCP_LOSS_DELAY_FULL               5u
#define PCP_LOSS_HOLD_CLOSED              6u
#define PCP_LOSS_RWAVE_QUEUE              7u
#define PCP_LOSS_DMA_PROMPT               8u
#define PCP_LOSS_DMA_DELAYED              9u
#define PCP_LOSS_DMA_OTHER                10u

/* verdicts of VERDICT words */
#define PCP_VERDICT_ACCEPTED              0u
#define PCP_VERDICT_REJECTED              1u
#define PCP_VERDICT_MISSED                2u
#define PCP_VERDICT_LEAD_OFF              3u

/* classes of EPOCH words */
#define PCP_EPOCH_CLASS_TIME_MARK         1u
#define PCP_EPOCH_CLASS_RWAVE             2u

/* gate codes of coincidence words */
#define PCP_GATE_OVERTIME                 62u
#define PCP_GATE_NONE                     63u

/* scanner time */
#define PCP_TIME_MARK_PERIOD              250000000ull

#endif
