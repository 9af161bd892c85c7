# Register map, the source of sw/sgr_regs.h, the register tables of the
# interface specification and the control testbench's table. Rerun
# scripts/gen_regs.py after a change.

from dataclasses import dataclass, field as dc_field


@dataclass
class Field:
    name: str
    msb: int
    lsb: int
    note: str = ""
    pulse: bool = False  # write 1 to act, reads 0


@dataclass
class Reg:
    name: str
    offset: int
    access: str  # RO, RW, W1C or IDLE (RW while halted and idle)
    reset: int = 0
    doc: str = ""
    fields: list = dc_field(default_factory=list)
    count: str = ""  # array length, an sgr_pkg expression
    index: str = ""  # index letter of an array
    stride: int = 4
    reset_doc: str = ""  # reset column text where the value depends on the build
    reset_sv: str = ""  # reset value for the testbench where it depends on the build
    prefix: str = ""  # header prefix of the field macros, empty for none
    width: int = 32  # bits of a register without fields
    list_fields: bool = True  # fields in the register map row, else in a table of their own


def bit(name, position, note=""):
    return Field(name, position, position, note)


def pulse(name, position, note=""):
    return Field(name, position, position, note, pulse=True)


FRAME_FLAGS = [
    bit("CHIRP_SHORT", 0, "a chirp closed short"),
    bit("CHIRP_LONG", 1, "beats were dropped outside a chirp"),
    bit("SLOT_ERROR", 2, "a chirp was written as zeros for its transmit slot"),
    bit("RANGE_OVERFLOW", 3, "a clip in DC removal, window or range FFT"),
    bit("DOPPLER_OVERFLOW", 4, "a clip in Doppler window, FFT or TDM correction"),
    bit("ANGLE_OVERFLOW", 5, "a clip in calibration or angle FFT"),
    bit("AXI_ERROR", 6, "a SLVERR or DECERR response, logged in the ``AXI_ERR`` registers"),
    bit("ECC_DOUBLE", 7, "a read with a double error in a protected memory"),
    bit("EXCESS_CHIRPS", 8, "chirps were dropped after a frame's last chirp"),
    bit("LIST_OVERFLOW", 9, "a frame had more than ``LIST_DEPTH`` detections"),
    bit("ADC_SATURATION", 10, "a received frame had a nonzero saturation total"),
    bit("CUBE_FORMAT", 11, "a compressed cube block was read with an exponent of 10 to 15"),
]

ERR_FIELDS = FRAME_FLAGS + [
    bit("INVALID_CONFIG", 16, "a frame was refused for an invalid profile or invalid regions"),
    bit("NO_FREE_SLOT", 17, "a frame was refused for want of a free slot"),
    bit("DISABLED", 18, "a frame was refused while ``CTRL.ENABLE`` was 0"),
    bit("ABORT_EARLY_START", 19, "a frame was aborted by a frame start on a port that had not finished it"),
    bit("ECC_CORRECTED", 20, "a read with a single error was corrected in a protected memory"),
    bit("ABORT_OVERFLOW", 21, "a frame was aborted by a chirp buffer overflow"),
]

IRQ_FIELDS = [bit("FRAME_DONE", 0), bit("FRAME_DROPPED", 1), bit("ERROR", 2)]

RING_PTR_FIELDS = [Field("OFFSET", 30, 0), bit("WRAP", 31)]


def region(name, offset, doc):
    return [
        Reg(f"{name}_LO", offset, "IDLE", doc=f"{doc}, bits [31:0]"),
        Reg(f"{name}_HI", offset + 4, "IDLE", doc=f"{doc}, bits [39:32]", width=8),
    ]


# RELEASE
ID_BLOCK = 0x5352
RELEASE = (1, 2)  # major, minor

REGISTERS = [
    Reg("ID", 0x000, "RO", (ID_BLOCK << 16) | (RELEASE[0] << 8) | RELEASE[1],
        f"reads release {RELEASE[0]}.{RELEASE[1]}",
        fields=[Field("MINOR", 7, 0, "release minor number"), Field("MAJOR", 15, 8, "release major number"),
                Field("BLOCK", 31, 16, f"block identifier 0x{ID_BLOCK:04X}, the letters SR")],
        prefix="ID"),
    Reg("BUILD", 0x004, "RO", reset_doc="build",
        reset_sv="{4'd0, 4'(NUM_TX), 4'd0, 4'($clog2(LIST_DEPTH)), 4'd0, 4'($clog2(RANGE_MAX)), "
                 "3'd0, 5'(NUM_RX)}",
        fields=[Field("NUM_RX", 4, 0), Field("RANGE_LOG2", 11, 8, "log2(RANGE_MAX)"),
                Field("LIST_LOG2", 19, 16, "log2(LIST_DEPTH)"), Field("NUM_TX", 27, 24)],
        prefix="BUILD"),
    Reg("CTRL", 0x008, "RW",
        fields=[bit("ENABLE", 0), pulse("COMMIT", 1, "write 1 to commit the staging profile")],
        prefix="CTRL"),
    Reg("STATUS", 0x00C, "RO", 0x1,
        fields=[bit("IDLE", 0), Field("SLOT0", 2, 1, "slot 0 state"), Field("SLOT1", 4, 3, "slot 1 state"),
                bit("RING_FULL", 5, "ring writer waiting for free bytes"),
                bit("INGRESS_BUSY", 6, "ingress has an open frame")],
        doc="slot states are 0 FREE, 1 FRONT and 2 BACK", prefix="STATUS"),
    Reg("IRQ_STATUS", 0x010, "W1C", fields=IRQ_FIELDS, prefix="IRQ"),
    Reg("IRQ_ENABLE", 0x014, "RW", fields=IRQ_FIELDS, doc="same bits as ``IRQ_STATUS``",
        list_fields=False),
    Reg("ERR_STATUS", 0x018, "W1C", fields=ERR_FIELDS,
        doc="[11:0] error flags of any frame (layout of the header error word), "
            "[21:16] the other errors (see error status bits)", prefix="ERR", list_fields=False),
    Reg("FRAME_NUM", 0x01C, "RO", doc="number of the last granted frame", width=16),
    Reg("FRAMES_DONE", 0x020, "RO", doc="headers written"),
    Reg("FRAMES_DROPPED", 0x024, "RO", doc="frames refused"),
    Reg("FRAMES_ABORTED", 0x028, "RO", doc="frames aborted"),
    Reg("LAST_DONE", 0x02C, "RO", doc="number of the last frame whose header was written", width=16),
    Reg("RING_WR_PTR", 0x030, "RO", fields=RING_PTR_FIELDS, prefix="RING"),
    Reg("RING_RD_PTR", 0x034, "RW", fields=RING_PTR_FIELDS, doc="same fields as ``RING_WR_PTR``",
        list_fields=False),
    Reg("AXI_ERR_COUNT", 0x038, "RO", doc="error responses"),
    Reg("AXI_ERR_INFO", 0x03C, "RO", doc="each of the last error",
        fields=[Field("RESP", 1, 0), Field("CLIENT", 4, 2, "block-wide client number"), bit("WRITE", 5)],
        prefix="AXI_ERR"),
    Reg("AXI_ERR_ADDR_LO", 0x040, "RO", doc="burst address of the last error, bits [31:0]"),
    Reg("AXI_ERR_ADDR_HI", 0x044, "RO", doc="burst address of the last error, bits [39:32]", width=8),
    Reg("DROPPED_BEATS", 0x048, "RO", doc="beats dropped outside a chirp"),
    Reg("EXCESS_CHIRPS", 0x04C, "RO", doc="chirp starts dropped after a port's last chirp of a frame, one per port"),
    *region("CUBE0_BASE", 0x050, "cube slot 0 base"),
    *region("CUBE1_BASE", 0x058, "cube slot 1 base"),
    Reg("CUBE_SIZE", 0x060, "IDLE", doc="bytes of each cube region"),
    *region("POWER0_BASE", 0x064, "power map 0 base"),
    *region("POWER1_BASE", 0x06C, "power map 1 base"),
    Reg("POWER_SIZE", 0x074, "IDLE", doc="bytes of each power region"),
    *region("RING_BASE", 0x078, "ring base"),
    Reg("RING_SIZE", 0x080, "IDLE", doc="ring bytes"),
    Reg("MEM_STAT_CTRL", 0x084, "RW",
        fields=[pulse("SNAPSHOT", 0, "copy every counter into its register"),
                pulse("CLEAR", 1, "zero every counter after the snapshot")],
        prefix="MEM_STAT"),
    Reg("REPAIR_BURSTS", 0x088, "RO", doc="runs of zeroed samples in the last received frame"),
    Reg("REPAIR_ZEROED", 0x08C, "RO", doc="zeroed samples in the last received frame"),
    Reg("ERR_ENABLE", 0x090, "RW", 0x003F0FFF, doc="``ERR_STATUS`` bits that set ``IRQ_STATUS.ERROR``",
        fields=ERR_FIELDS, list_fields=False),
    Reg("ECC_INJECT", 0x094, "RW", doc="see ECC",
        fields=[Field("BIT_A", 7, 0, "code word bit"), Field("BIT_B", 15, 8, "second bit"),
                bit("TWO_BITS", 16), bit("CONTINUOUS", 17, "every write"),
                bit("ARM", 18, "cleared when a single injection is done"),
                Field("MEMORY", 21, 20, "0 chirp buffer, 1 tile buffers and block staging, 2 plane buffers")],
        prefix="ECC_INJECT"),
    Reg("ECC_CLEAR", 0x098, "RW", doc="write 1 to clear the counts and address of a memory",
        fields=[pulse("CHIRP", 0), pulse("TILE", 1), pulse("PLANE", 2)], prefix="ECC_CLEAR"),
    Reg("ECC_CORRECTED", 0x0A0, "RO", count="NUM_ECC_MEMS", index="m", stride=16,
        doc="corrected reads of memory ``m`` (0 chirp buffer, 1 tile buffers and block staging, 2 plane buffers), "
            "saturating"),
    Reg("ECC_UNCORRECTED", 0x0A4, "RO", count="NUM_ECC_MEMS", index="m", stride=16,
        doc="reads of memory ``m`` with a double error, saturating"),
    Reg("ECC_ERR_ADDR", 0x0A8, "RO", count="NUM_ECC_MEMS", index="m", stride=16,
        doc="first double error of memory ``m`` since its clear",
        fields=[Field("ADDR", 19, 0, "bank and word"), bit("VALID", 31)], prefix="ECC_ERR"),
    Reg("MEM_BEATS", 0x200, "RO", count="NUM_WR_CLIENTS + NUM_RD_CLIENTS", index="c", stride=16,
        doc="data beats of client ``c`` at the last snapshot"),
    Reg("MEM_BURSTS", 0x204, "RO", count="NUM_WR_CLIENTS + NUM_RD_CLIENTS", index="c", stride=16,
        doc="bursts of client ``c`` at the last snapshot"),
    Reg("MEM_ACTIVE", 0x208, "RO", count="NUM_WR_CLIENTS + NUM_RD_CLIENTS", index="c", stride=16,
        doc="active cycles of client ``c`` (request offered or accepted beats not yet moved) "
            "at the last snapshot"),
    Reg("ADC_SAT", 0x300, "RO", count="NUM_RX", index="x", width=16,
        doc="saturated samples of receive channel ``x`` in the last received frame"),
]

# Profile words, at their offset from the staging base 0x100 and the
# committed base 0x180
PROFILE_STAGING = 0x100
PROFILE_COMMITTED = 0x180

PROFILE = [
    Reg("SIZE", 0x00, "RW",
        fields=[Field("N_LOG2", 3, 0), Field("L_LOG2", 7, 4), bit("COMPRESS", 8, "cube in block floating point")]),
    Reg("RANGE_SCALE", 0x04, "RW", fields=[Field("RANGE_SCALE", 9, 0)]),
    Reg("DOPPLER_SCALE", 0x08, "RW", fields=[Field("DOPPLER_SCALE", 7, 0)]),
    Reg("ANGLE", 0x0C, "RW",
        fields=[Field("AZ_SCALE", 5, 0), Field("EL_SCALE", 11, 8), Field("PEAK_RATIO_SHIFT", 20, 16)]),
    Reg("POWER", 0x10, "RW", fields=[Field("POWER_SHIFT", 4, 0)]),
    Reg("CFAR", 0x14, "RW",
        fields=[bit("CFAR_DOPPLER_EN", 0), bit("CFAR_RANGE_EN", 1), bit("CFAR_PEAK_EN", 2),
                Field("CFAR_MODE", 5, 4, "0 CA, 1 GO, 2 SO"), Field("CFAR_GD", 10, 8),
                Field("CFAR_TD", 20, 16), Field("CFAR_GR", 26, 24)]),
    Reg("CFAR_RANGE", 0x18, "RW", fields=[Field("CFAR_TR", 4, 0), Field("CFAR_OS_K", 13, 8)]),
    Reg("CFAR_ALPHA", 0x1C, "RW", fields=[Field("CFAR_ALPHA_D", 15, 0), Field("CFAR_ALPHA_R", 31, 16)]),
    Reg("BANKS", 0x20, "RW",
        fields=[bit("RWIN_BANK", 0, "range window"), bit("DWIN_BANK", 1, "Doppler window"),
                bit("CAL_BANK", 2, "calibration"), bit("MAP_BANK", 3, "channel map")]),
    Reg("REPAIR", 0x24, "RW",
        fields=[bit("REPAIR_EN", 0), Field("REPAIR_THRESH", 15, 8), Field("REPAIR_TAPER", 21, 16)]),
    Reg("REPAIR_BURST", 0x28, "RW", fields=[Field("REPAIR_MAX_BURST", 9, 0)]),
    Reg("TDM", 0x2C, "RW", fields=[bit("TDM_EN", 0), Field("TDM_STEP", 31, 16)]),
    Reg("TIMEOUT", 0x30, "RW", fields=[Field("CHIRP_TIMEOUT", 15, 0, "cycles")]),
    Reg("MIMO", 0x34, "RW",
        fields=[bit("MODE", 0, "0 TDM, 1 DDM"), Field("DDM_BANDS", 6, 4, "log2 of the band count M"),
                Field("DDM_AMBIG_SHIFT", 12, 8, "ambiguity threshold"),
                Field("TX_ENABLE", 27, 16, "DDM transmitters on, bit k transmitter k")]),
    Reg("DDM_BAND0", 0x38, "RW", fields=[Field(f"TX{k}_BAND", 4 * k + 3, 4 * k) for k in range(8)]),
    Reg("DDM_BAND1", 0x3C, "RW", fields=[Field(f"TX{k}_BAND", 4 * k - 29, 4 * k - 32) for k in range(8, 12)]),
]

# Memory port clients, in counter order
CLIENTS = ["CUBE_WRITE", "DOPPLER_WRITE", "PCLOUD_WRITE", "DOPPLER_READ", "ANGLE_READ"]

# Constants of the header that are no register
CONSTANTS = [
    ("Values of ID", [
        ("ID_BLOCK_VALUE", f"0x{ID_BLOCK:04X}u"), ("RELEASE_MAJOR", f"{RELEASE[0]}u"),
        ("RELEASE_MINOR", f"{RELEASE[1]}u"),
    ]),
    ("Slot states in STATUS", [("SLOT_FREE", "0u"), ("SLOT_FRONT", "1u"), ("SLOT_BACK", "2u")]),
    ("CFAR modes", [("CFAR_CA", "0u"), ("CFAR_GO", "1u"), ("CFAR_SO", "2u")]),
    ("Region base pairs of slot s", [
        ("CUBE_BASE_LO(s)", "(SGR_CUBE0_BASE_LO + 8u * (s))"),
        ("CUBE_BASE_HI(s)", "(SGR_CUBE0_BASE_HI + 8u * (s))"),
        ("POWER_BASE_LO(s)", "(SGR_POWER0_BASE_LO + 8u * (s))"),
        ("POWER_BASE_HI(s)", "(SGR_POWER0_BASE_HI + 8u * (s))"),
        ("BASE_HI_MASK", "0x000000FFu"),
    ]),
    ("Frame flags of ERR_STATUS and of the header error word", [("ERR_FRAME_MASK", "0x00000FFFu")]),
    ("ECC memories", [("ECC_CHIRP", "0u"), ("ECC_TILE", "1u"), ("ECC_PLANE", "2u")]),
    ("Coefficient tables, two banks each, one 32-bit word per entry", [
        ("RWIN_BANK(b)", "(0x4000u + 0x1000u * (b))"),
        ("DWIN_BANK(b)", "(0x6000u + 0x400u * (b))"),
        ("CAL_BANK(b)", "(0x6800u + 0x400u * (b))"),
        ("MAP_BANK(b)", "(0x7000u + 0x400u * (b))"),
        ("TABLE_ENTRY(bank, i)", "((bank) + 4u * (i))"),
    ]),
    ("Table entries", [
        ("WIN_COEF_MASK", "0x0000FFFFu"), ("WIN_ONE", "32768u"),
        ("CAL_I_SHIFT", "0u"), ("CAL_I_MASK", "0x0000FFFFu"),
        ("CAL_Q_SHIFT", "16u"), ("CAL_Q_MASK", "0xFFFF0000u"), ("CAL_ONE", "16384"),
        ("MAP_COLUMN_SHIFT", "0u"), ("MAP_COLUMN_MASK", "0x0000003Fu"),
        ("MAP_ROW_SHIFT", "8u"), ("MAP_ROW_MASK", "0x00000F00u"), ("MAP_VALID", "0x00008000u"),
    ]),
    ("Frame header, 32-bit word index", [
        ("HDR_FRAME", "0u"), ("HDR_RECORDS", "1u"), ("HDR_DETECTIONS", "2u"), ("HDR_DROPPED", "3u"),
        ("HDR_ERRORS", "4u"), ("HDR_PROFILE", "5u"), ("HDR_ADC_SATURATION", "6u"), ("HDR_MAGIC", "7u"),
        ("HDR_MAGIC_VALUE", "0x48535253u"), ("HDR_BYTES", "32u"),
        ("HDR_N_LOG2_MASK", "0x0000000Fu"), ("HDR_L_LOG2_SHIFT", "4u"), ("HDR_L_LOG2_MASK", "0x000000F0u"),
        ("HDR_SLOT", "0x00000100u"), ("HDR_COMPRESS", "0x00000200u"),
        ("HDR_RUNS_SHIFT", "16u"), ("HDR_RUNS_MASK", "0xFFFF0000u"),
    ]),
    ("Record, 32-bit word index", [
        ("REC_BINS", "0u"), ("REC_ANGLES", "1u"), ("REC_SNR", "2u"), ("REC_POWER", "3u"),
        ("REC_BYTES", "16u"), ("REC_RANGE_MASK", "0x000003FFu"),
        ("REC_DOPPLER_SHIFT", "16u"), ("REC_DOPPLER_MASK", "0x00FF0000u"),
        ("REC_PEAK", "0x01000000u"), ("REC_HAS_SECOND", "0x02000000u"),
        ("REC_ANGLE_OVERFLOW", "0x04000000u"),
        ("REC_AZIMUTH_SHIFT", "0u"), ("REC_AZIMUTH_MASK", "0x0000FFFFu"),
        ("REC_ELEVATION_SHIFT", "16u"), ("REC_ELEVATION_MASK", "0xFFFF0000u"),
        ("REC_SNR_MASK", "0x0000FFFFu"),
    ]),
]
