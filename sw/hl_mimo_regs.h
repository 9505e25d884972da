#ifndef HL_MIMO_REGS_H
#define HL_MIMO_REGS_H

/* REGISTER ADDRESSES */
#define HL_MIMO_REG_ID              0x000u
#define HL_MIMO_REG_CONFIG          0x004u
#define HL_MIMO_REG_CTRL            0x010u
#define HL_MIMO_REG_MODE            0x014u
#define HL_MIMO_REG_MODULATION      0x018u
#define HL_MIMO_REG_LLR             0x01Cu
#define HL_MIMO_REG_ACT_MODE        0x020u
#define HL_MIMO_REG_ACT_MODULATION  0x024u
#define HL_MIMO_REG_ACT_LLR         0x028u
#define HL_MIMO_REG_STATUS          0x030u
#define HL_MIMO_REG_IRQ_ENABLE      0x034u
#define HL_MIMO_REG_BANK            0x038u
#define HL_MIMO_REG_SWAP_WAIT       0x03Cu
#define HL_MIMO_REG_SAT_IN          0x040u
#define HL_MIMO_REG_SAT_ROT         0x044u
#define HL_MIMO_REG_SAT_LLR         0x048u
#define HL_MIMO_REG_CSI_CLAMP       0x04Cu
#define HL_MIMO_REG_RANK            0x050u
#define HL_MIMO_REG_ERR_VEC         0x054u

/* ID */
#define HL_MIMO_ID_VALUE            0x484C4D01u

/* CONFIG */
#define HL_MIMO_CONFIG_MAX_STREAMS_SHIFT  0
#define HL_MIMO_CONFIG_MAX_STREAMS_MASK   0x00000007u
#define HL_MIMO_CONFIG_MAX_RX_SHIFT       3
#define HL_MIMO_CONFIG_MAX_RX_MASK        0x00000038u
#define HL_MIMO_CONFIG_K_MAX_SHIFT        6
#define HL_MIMO_CONFIG_K_MAX_MASK         0x000007C0u
#define HL_MIMO_CONFIG_LOG2_TONES_SHIFT   11
#define HL_MIMO_CONFIG_LOG2_TONES_MASK    0x0000F800u

/* CTRL */
#define HL_MIMO_CTRL_COMMIT_SHIFT   0
#define HL_MIMO_CTRL_COMMIT_MASK    0x00000001u
#define HL_MIMO_CTRL_CANCEL_SHIFT   1
#define HL_MIMO_CTRL_CANCEL_MASK    0x00000002u

/* MODE AND ACT_MODE */
#define HL_MIMO_MODE_DET_SHIFT      0
#define HL_MIMO_MODE_DET_MASK       0x00000003u
#define HL_MIMO_MODE_KSEL_SHIFT     2
#define HL_MIMO_MODE_KSEL_MASK      0x0000000Cu
#define HL_MIMO_MODE_PRESEL_SHIFT   4
#define HL_MIMO_MODE_PRESEL_MASK    0x00000010u
#define HL_MIMO_MODE_RESET          0x00000000u

#define HL_MIMO_DET_MMSE            0u
#define HL_MIMO_DET_MMSE_SIC        1u
#define HL_MIMO_DET_KBEST           2u

/* KSEL for a list of k entries, k = 4, 8, 12 or 16 and at most CONFIG K_MAX */
#define HL_MIMO_KSEL(k)             ((k) / 4u - 1u)

/* MODULATION AND ACT_MODULATION */
#define HL_MIMO_MODULATION_SHIFT(s) (3 * (s))
#define HL_MIMO_MODULATION_MASK(s)  (0x7u << (3 * (s)))
#define HL_MIMO_MODULATION_RESET    0x00000249u

#define HL_MIMO_MOD_BPSK            0u
#define HL_MIMO_MOD_QPSK            1u
#define HL_MIMO_MOD_QAM16           2u
#define HL_MIMO_MOD_QAM64           3u
#define HL_MIMO_MOD_QAM256          4u
#define HL_MIMO_MOD_QAM1024         5u
#define HL_MIMO_MOD_QAM4096         6u

/* LLR AND ACT_LLR */
#define HL_MIMO_LLR_SCALE_SHIFT     0
#define HL_MIMO_LLR_SCALE_MASK      0x000000FFu
#define HL_MIMO_LLR_CLIP_SHIFT      8
#define HL_MIMO_LLR_CLIP_MASK       0x00007F00u
#define HL_MIMO_LLR_RESET           0x00007F10u

/* STATUS AND IRQ_ENABLE */
#define HL_MIMO_STATUS_CSI_RANGE    0x00000001u
#define HL_MIMO_STATUS_CSI_TONE     0x00000002u
#define HL_MIMO_STATUS_CSI_FRAME    0x00000004u
#define HL_MIMO_STATUS_CSI_NRX      0x00000008u
#define HL_MIMO_STATUS_RX_ERR_VEC   0x00000010u
#define HL_MIMO_STATUS_SET_DISCARD  0x00000020u
#define HL_MIMO_STATUS_RX_FLAG      0x00000040u
#define HL_MIMO_STATUS_SAT          0x00000080u
#define HL_MIMO_STATUS_SIGMA_CLAMP  0x00000100u
#define HL_MIMO_STATUS_RANK         0x00000200u
#define HL_MIMO_STATUS_SWAP_GIVEUP  0x00000400u
#define HL_MIMO_STATUS_CSI_GEOM     0x00000800u
#define HL_MIMO_STATUS_MASK         0x00000FFFu
#define HL_MIMO_STATUS_RESET        0x00000000u
#define HL_MIMO_IRQ_ENABLE_RESET    0x00000000u

/* BANK */
#define HL_MIMO_BANK_STATE_SHIFT(b) (8 * (b))
#define HL_MIMO_BANK_STATE_MASK(b)  (0x7u << (8 * (b)))
#define HL_MIMO_BANK_SET_SHIFT(b)   (8 * (b) + 4)
#define HL_MIMO_BANK_SET_MASK(b)    (0xFu << (8 * (b) + 4))

#define HL_MIMO_BANK_FREE           0u
#define HL_MIMO_BANK_WRITING        1u
#define HL_MIMO_BANK_READY          2u
#define HL_MIMO_BANK_READING        3u
#define HL_MIMO_BANK_DRAINING       4u

/* SWAP_WAIT */
#define HL_MIMO_SWAP_WAIT_SHIFT     0
#define HL_MIMO_SWAP_WAIT_MASK      0x0000FFFFu
#define HL_MIMO_SWAP_WAIT_RESET     0x00000000u

/* COUNTERS */
#define HL_MIMO_COUNTER_MAX         0xFFFFFFFFu
#define HL_MIMO_COUNTER_RESET       0x00000000u

#endif
