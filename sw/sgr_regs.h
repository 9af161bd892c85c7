#ifndef SGR_REGS_H
#define SGR_REGS_H

#include <stdint.h>

/* Byte offsets from the APB base of the block */
#define SGR_ID                  0x000u
#define SGR_BUILD               0x004u
#define SGR_CTRL                0x008u
#define SGR_STATUS              0x00Cu
#define SGR_IRQ_STATUS          0x010u
#define SGR_IRQ_ENABLE          0x014u
#define SGR_ERR_STATUS          0x018u
#define SGR_FRAME_NUM           0x01Cu
#define SGR_FRAMES_DONE         0x020u
#define SGR_FRAMES_DROPPED      0x024u
#define SGR_FRAMES_ABORTED      0x028u
#define SGR_LAST_DONE           0x02Cu
#define SGR_RING_WR_PTR         0x030u
#define SGR_RING_RD_PTR         0x034u
#define SGR_AXI_ERR_COUNT       0x038u
#define SGR_AXI_ERR_INFO        0x03Cu
#define SGR_AXI_ERR_ADDR_LO     0x040u
#define SGR_AXI_ERR_ADDR_HI     0x044u
#define SGR_DROPPED_BEATS       0x048u
#define SGR_EXCESS_CHIRPS       0x04Cu
#define SGR_CUBE0_BASE_LO       0x050u
#define SGR_CUBE0_BASE_HI       0x054u
#define SGR_CUBE1_BASE_LO       0x058u
#define SGR_CUBE1_BASE_HI       0x05Cu
#define SGR_CUBE_SIZE           0x060u
#define SGR_POWER0_BASE_LO      0x064u
#define SGR_POWER0_BASE_HI      0x068u
#define SGR_POWER1_BASE_LO      0x06Cu
#define SGR_POWER1_BASE_HI      0x070u
#define SGR_POWER_SIZE          0x074u
#define SGR_RING_BASE_LO        0x078u
#define SGR_RING_BASE_HI        0x07Cu
#define SGR_RING_SIZE           0x080u

#define SGR_CUBE_BASE_LO(s)     (SGR_CUBE0_BASE_LO + 8u * (s))
#define SGR_CUBE_BASE_HI(s)     (SGR_CUBE0_BASE_HI + 8u * (s))
#define SGR_POWER_BASE_LO(s)    (SGR_POWER0_BASE_LO + 8u * (s))
#define SGR_POWER_BASE_HI(s)    (SGR_POWER0_BASE_HI + 8u * (s))
#define SGR_BASE_HI_MASK        0x000000FFu

/* Profile registers: staging set, read-only committed copy */
#define SGR_PROFILE_STAGING     0x100u
#define SGR_PROFILE_COMMITTED   0x180u
#define SGR_PROFILE_WORDS       13u

#define SGR_PROF_SIZE           0x00u
#define SGR_PROF_RANGE_SCALE    0x04u
#define SGR_PROF_DOPPLER_SCALE  0x08u
#define SGR_PROF_ANGLE          0x0Cu
#define SGR_PROF_POWER          0x10u
#define SGR_PROF_CFAR           0x14u
#define SGR_PROF_CFAR_RANGE     0x18u
#define SGR_PROF_CFAR_ALPHA     0x1Cu
#define SGR_PROF_BANKS          0x20u
#define SGR_PROF_REPAIR         0x24u
#define SGR_PROF_REPAIR_BURST   0x28u
#define SGR_PROF_TDM            0x2Cu
#define SGR_PROF_TIMEOUT        0x30u

/* Memory port counters of client c, saturation count of receive channel x */
#define SGR_MEM_BEATS(c)        (0x200u + 16u * (c))
#define SGR_MEM_BURSTS(c)       (0x204u + 16u * (c))
#define SGR_MEM_ACTIVE(c)       (0x208u + 16u * (c))
#define SGR_ADC_SAT(x)          (0x300u + 4u * (x))

#define SGR_CLIENT_CUBE_WRITE   0u
#define SGR_CLIENT_DOPPLER_WRITE 1u
#define SGR_CLIENT_PCLOUD_WRITE 2u
#define SGR_CLIENT_DOPPLER_READ 3u
#define SGR_CLIENT_ANGLE_READ   4u

/* Coefficient tables, two banks each, one 32-bit word per entry */
#define SGR_RWIN_BANK(b)        (0x4000u + 0x1000u * (b))
#define SGR_DWIN_BANK(b)        (0x6000u + 0x400u * (b))
#define SGR_CAL_BANK(b)         (0x6800u + 0x400u * (b))
#define SGR_MAP_BANK(b)         (0x7000u + 0x400u * (b))
#define SGR_TABLE_ENTRY(bank, i) ((bank) + 4u * (i))

/* ID and BUILD */
#define SGR_ID_VALUE            0x53520100u
#define SGR_BUILD_NUM_RX_SHIFT  0u
#define SGR_BUILD_NUM_RX_MASK   0x0000001Fu
#define SGR_BUILD_RANGE_LOG2_SHIFT 8u
#define SGR_BUILD_RANGE_LOG2_MASK 0x00000F00u
#define SGR_BUILD_LIST_LOG2_SHIFT 16u
#define SGR_BUILD_LIST_LOG2_MASK 0x000F0000u
#define SGR_BUILD_NUM_TX_SHIFT  24u
#define SGR_BUILD_NUM_TX_MASK   0x0F000000u

/* CTRL */
#define SGR_CTRL_ENABLE         0x00000001u
#define SGR_CTRL_COMMIT         0x00000002u

/* STATUS */
#define SGR_STATUS_IDLE         0x00000001u
#define SGR_STATUS_SLOT0_SHIFT  1u
#define SGR_STATUS_SLOT0_MASK   0x00000006u
#define SGR_STATUS_SLOT1_SHIFT  3u
#define SGR_STATUS_SLOT1_MASK   0x00000018u
#define SGR_STATUS_RING_FULL    0x00000020u
#define SGR_STATUS_INGRESS_BUSY 0x00000040u

#define SGR_SLOT_FREE           0u
#define SGR_SLOT_FRONT          1u
#define SGR_SLOT_BACK           2u

/* IRQ_STATUS and IRQ_ENABLE */
#define SGR_IRQ_FRAME_DONE      0x00000001u
#define SGR_IRQ_FRAME_DROPPED   0x00000002u
#define SGR_IRQ_ERROR           0x00000004u

/* ERR_STATUS, and the error word of a frame header in bits [10:0] */
#define SGR_ERR_CHIRP_SHORT     0x00000001u
#define SGR_ERR_CHIRP_LONG      0x00000002u
#define SGR_ERR_SLOT_ERROR      0x00000004u
#define SGR_ERR_RANGE_OVERFLOW  0x00000008u
#define SGR_ERR_DOPPLER_OVERFLOW 0x00000010u
#define SGR_ERR_ANGLE_OVERFLOW  0x00000020u
#define SGR_ERR_AXI_ERROR       0x00000040u
#define SGR_ERR_ECC_DOUBLE      0x00000080u
#define SGR_ERR_EXCESS_CHIRPS   0x00000100u
#define SGR_ERR_LIST_OVERFLOW   0x00000200u
#define SGR_ERR_ADC_SATURATION  0x00000400u
#define SGR_ERR_FRAME_MASK      0x000007FFu
#define SGR_ERR_INVALID_CONFIG  0x00010000u
#define SGR_ERR_NO_FREE_SLOT    0x00020000u
#define SGR_ERR_DISABLED        0x00040000u
#define SGR_ERR_ABORTED         0x00080000u

/* RING_WR_PTR and RING_RD_PTR */
#define SGR_RING_OFFSET_MASK    0x7FFFFFFFu
#define SGR_RING_WRAP           0x80000000u

/* AXI_ERR_INFO */
#define SGR_AXI_ERR_RESP_SHIFT  0u
#define SGR_AXI_ERR_RESP_MASK   0x00000003u
#define SGR_AXI_ERR_CLIENT_SHIFT 2u
#define SGR_AXI_ERR_CLIENT_MASK 0x0000000Cu
#define SGR_AXI_ERR_WRITE       0x00000010u

/* Profile word 0x00 */
#define SGR_PROF_N_LOG2_SHIFT   0u
#define SGR_PROF_N_LOG2_MASK    0x0000000Fu
#define SGR_PROF_L_LOG2_SHIFT   4u
#define SGR_PROF_L_LOG2_MASK    0x000000F0u

/* Profile words 0x04 and 0x08 */
#define SGR_PROF_RANGE_SCALE_MASK 0x000003FFu
#define SGR_PROF_DOPPLER_SCALE_MASK 0x000000FFu

/* Profile word 0x0C */
#define SGR_PROF_AZ_SCALE_SHIFT 0u
#define SGR_PROF_AZ_SCALE_MASK  0x0000003Fu
#define SGR_PROF_EL_SCALE_SHIFT 8u
#define SGR_PROF_EL_SCALE_MASK  0x00000F00u
#define SGR_PROF_PEAK_RATIO_SHIFT_SHIFT 16u
#define SGR_PROF_PEAK_RATIO_SHIFT_MASK 0x001F0000u

/* Profile word 0x10 */
#define SGR_PROF_POWER_SHIFT_MASK 0x0000001Fu

/* Profile word 0x14 */
#define SGR_PROF_CFAR_DOPPLER_EN 0x00000001u
#define SGR_PROF_CFAR_RANGE_EN  0x00000002u
#define SGR_PROF_CFAR_PEAK_EN   0x00000004u
#define SGR_PROF_CFAR_MODE_SHIFT 4u
#define SGR_PROF_CFAR_MODE_MASK 0x00000030u
#define SGR_PROF_CFAR_GD_SHIFT  8u
#define SGR_PROF_CFAR_GD_MASK   0x00000700u
#define SGR_PROF_CFAR_TD_SHIFT  16u
#define SGR_PROF_CFAR_TD_MASK   0x001F0000u
#define SGR_PROF_CFAR_GR_SHIFT  24u
#define SGR_PROF_CFAR_GR_MASK   0x07000000u

#define SGR_CFAR_CA             0u
#define SGR_CFAR_GO             1u
#define SGR_CFAR_SO             2u

/* Profile word 0x18 */
#define SGR_PROF_CFAR_TR_SHIFT  0u
#define SGR_PROF_CFAR_TR_MASK   0x0000001Fu
#define SGR_PROF_CFAR_OS_K_SHIFT 8u
#define SGR_PROF_CFAR_OS_K_MASK 0x00003F00u

/* Profile word 0x1C */
#define SGR_PROF_CFAR_ALPHA_D_SHIFT 0u
#define SGR_PROF_CFAR_ALPHA_D_MASK 0x0000FFFFu
#define SGR_PROF_CFAR_ALPHA_R_SHIFT 16u
#define SGR_PROF_CFAR_ALPHA_R_MASK 0xFFFF0000u

/* Profile word 0x20 */
#define SGR_PROF_RWIN_BANK      0x00000001u
#define SGR_PROF_DWIN_BANK      0x00000002u
#define SGR_PROF_CAL_BANK       0x00000004u
#define SGR_PROF_MAP_BANK       0x00000008u

/* Profile word 0x24 */
#define SGR_PROF_REPAIR_EN      0x00000001u
#define SGR_PROF_REPAIR_THRESH_SHIFT 8u
#define SGR_PROF_REPAIR_THRESH_MASK 0x0000FF00u
#define SGR_PROF_REPAIR_TAPER_SHIFT 16u
#define SGR_PROF_REPAIR_TAPER_MASK 0x003F0000u

/* Profile word 0x28 */
#define SGR_PROF_REPAIR_MAX_BURST_MASK 0x000003FFu

/* Profile word 0x2C */
#define SGR_PROF_TDM_EN         0x00000001u
#define SGR_PROF_TDM_STEP_SHIFT 16u
#define SGR_PROF_TDM_STEP_MASK  0xFFFF0000u

/* Profile word 0x30 */
#define SGR_PROF_CHIRP_TIMEOUT_MASK 0x0000FFFFu

/* Table entries */
#define SGR_WIN_COEF_MASK       0x0000FFFFu
#define SGR_WIN_ONE             32768u
#define SGR_CAL_I_SHIFT         0u
#define SGR_CAL_I_MASK          0x0000FFFFu
#define SGR_CAL_Q_SHIFT         16u
#define SGR_CAL_Q_MASK          0xFFFF0000u
#define SGR_CAL_ONE             16384
#define SGR_MAP_COLUMN_SHIFT    0u
#define SGR_MAP_COLUMN_MASK     0x0000003Fu
#define SGR_MAP_ROW_SHIFT       8u
#define SGR_MAP_ROW_MASK        0x00000F00u
#define SGR_MAP_VALID           0x00008000u

/* Frame header, 32-bit word index */
#define SGR_HDR_FRAME           0u
#define SGR_HDR_RECORDS         1u
#define SGR_HDR_DETECTIONS      2u
#define SGR_HDR_DROPPED         3u
#define SGR_HDR_ERRORS          4u
#define SGR_HDR_PROFILE         5u
#define SGR_HDR_ADC_SATURATION  6u
#define SGR_HDR_MAGIC           7u
#define SGR_HDR_MAGIC_VALUE     0x48535253u
#define SGR_HDR_BYTES           32u

/* Record, 32-bit word index */
#define SGR_REC_BINS            0u
#define SGR_REC_ANGLES          1u
#define SGR_REC_SNR             2u
#define SGR_REC_POWER           3u
#define SGR_REC_BYTES           16u
#define SGR_REC_RANGE_MASK      0x000003FFu
#define SGR_REC_DOPPLER_SHIFT   16u
#define SGR_REC_DOPPLER_MASK    0x00FF0000u
#define SGR_REC_PEAK            0x01000000u
#define SGR_REC_HAS_SECOND      0x02000000u
#define SGR_REC_ANGLE_OVERFLOW  0x04000000u
#define SGR_REC_AZIMUTH_SHIFT   0u
#define SGR_REC_AZIMUTH_MASK    0x0000FFFFu
#define SGR_REC_ELEVATION_SHIFT 16u
#define SGR_REC_ELEVATION_MASK  0xFFFF0000u
#define SGR_REC_SNR_MASK        0x0000FFFFu

static inline uint32_t sgr_field(uint32_t word, uint32_t mask, uint32_t shift)
{
    return (word & mask) >> shift;
}

#endif
