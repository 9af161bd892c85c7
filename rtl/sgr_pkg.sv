// Parameters, types and encodings shared by every unit of the signal processor.
`include "sgr_config.svh"

package sgr_pkg;

  // BUILD PARAMETERS
  localparam int unsigned NUM_RX = `SGR_NUM_RX;
  localparam int unsigned NUM_PORTS = NUM_RX / 4;
  localparam int unsigned NUM_PAIRS = NUM_RX / 2;
  localparam int unsigned NUM_TX = 12;
  localparam int unsigned NUM_VCH = NUM_TX * NUM_RX;
  localparam int unsigned RANGE_MIN = 128;
  localparam int unsigned RANGE_MAX = `SGR_RANGE_MAX;
  localparam int unsigned LOOPS_MIN = 32;
  localparam int unsigned LOOPS_MAX = 256;
  localparam int unsigned LIST_DEPTH = `SGR_LIST_DEPTH;
  localparam int unsigned TILE_CHIRPS = 64 / NUM_RX;  // chirps per 256-byte tile

  // FIELD WIDTHS
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned RANGE_W = $clog2(RANGE_MAX);  // range bin or sample index
  localparam int unsigned LOOP_W = $clog2(LOOPS_MAX);  // loop or Doppler bin
  localparam int unsigned NLOG2_W = 4;  // log2 of a transform size
  localparam int unsigned TX_W = 4;
  localparam int unsigned RX_W = $clog2(NUM_RX);
  localparam int unsigned PAIR_W = (NUM_PAIRS > 1) ? $clog2(NUM_PAIRS) : 1;
  localparam int unsigned VCH_W = $clog2(NUM_VCH);
  localparam int unsigned CHIRP_W = $clog2(LOOPS_MAX * NUM_TX);
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned LIST_W = $clog2(LIST_DEPTH) + 1;  // count 0 to LIST_DEPTH
  localparam int unsigned SUM_W = SAMPLE_W + RANGE_W;  // per-chirp channel sum
  localparam int unsigned POWER_W = 32;
  localparam int unsigned ANGLE_W = 16;  // signed bin, 8 fraction bits

  // BUS WIDTHS
  localparam int unsigned AXIS_DATA_W = 128;
  localparam int unsigned AXIS_USER_W = 6;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_ID_W = 5;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // TUSER FIELDS
  localparam int unsigned TUSER_FRAME_BIT = 0;
  localparam int unsigned TUSER_CHIRP_BIT = 1;
  localparam int unsigned TUSER_TX_LSB = 2;
  localparam int unsigned FRAME_REQ_LATENCY = 2;  // cycles from a frame-start beat to its request

  // MEMORY PORT
  localparam int unsigned NUM_WR_CLIENTS = 3;
  localparam int unsigned NUM_RD_CLIENTS = 2;
  localparam int unsigned NUM_ERR_SOURCES = 4;  // ingress, cube writer, Doppler, angle
  localparam int unsigned WR_CUBE = 0;  // write client index and AWID
  localparam int unsigned WR_DOPPLER = 1;
  localparam int unsigned WR_PCLOUD = 2;
  localparam int unsigned RD_DOPPLER = 0;  // read client index
  localparam int unsigned RD_ANGLE = 1;
  localparam int unsigned CLIENT_W = 3;  // block-wide client number, reads after writes
  localparam int unsigned NUM_TAGS = 32;
  localparam int unsigned DOPPLER_TAGS = 24;
  localparam int unsigned ANGLE_TAGS = 8;
  localparam int unsigned MAX_BURST = 16;
  localparam int unsigned MAX_WRITES = 16;  // write bursts outstanding on AW
  localparam int unsigned DEST_W = 16;  // read destination beat offset
  localparam int unsigned BURST_LEN_W = 4;  // beats minus one

  typedef logic [AXI_ADDR_W-1:0] addr_t;

  // A 40-bit address as its two APB words
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - 32;
  typedef struct packed {
    logic [ADDR_HI_W-1:0] hi;
    logic [31:0] lo;
  } addr_words_t;

  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  // SAMPLES
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } cplx_t;

  // SLOT OWNERSHIP
  typedef enum logic [1:0] {
    SLOT_FREE  = 2'd0,
    SLOT_FRONT = 2'd1,
    SLOT_BACK  = 2'd2
  } slot_state_e;

  typedef enum logic [1:0] {
    CFAR_CA = 2'd0,
    CFAR_GO = 2'd1,
    CFAR_SO = 2'd2
  } cfar_mode_e;

  // ERROR FLAGS OF A FRAME
  typedef struct packed {
    logic [3:0] reserved;
    logic cube_format;  // compressed block read with an exponent over 9
    logic adc_saturation;
    logic list_overflow;
    logic excess_chirps;
    logic ecc_double;
    logic axi_error;
    logic angle_overflow;
    logic doppler_overflow;
    logic range_overflow;
    logic slot_error;
    logic chirp_long;
    logic chirp_short;
  } err_flags_t;

  // REASONS OF A FRAME ABORT
  typedef struct packed {
    logic overflow;  // chirp start into an unreleased chirp-buffer half
    logic early_start;  // frame start on a port inside the frame
  } abort_reason_t;

  // DOPPLER-DIVISION MIMO
  localparam int unsigned DDM_BANDS_MAX = 16;
  localparam int unsigned DDM_BAND_W = 4;
  localparam int unsigned DDM_RUN_PLANES = 8;  // planes per plane buffer in a DDM frame
  localparam int unsigned SNAP_SAMPLES = (NUM_VCH > 16 * NUM_RX) ? NUM_VCH : 16 * NUM_RX;

  typedef enum logic {
    MIMO_TDM = 1'b0,
    MIMO_DDM = 1'b1
  } mimo_e;

  // RUN-TIME PROFILE
  typedef struct packed {
    logic [NLOG2_W-1:0] n_log2;  // range size
    logic [NLOG2_W-1:0] l_log2;  // loops
    logic [9:0] range_scale;  // one bit per butterfly stage, stage 0 first
    logic [7:0] doppler_scale;
    logic [5:0] az_scale;
    logic [3:0] el_scale;
    logic [4:0] peak_ratio_shift;
    logic [4:0] power_shift;
    logic cfar_doppler_en;
    logic cfar_range_en;
    logic cfar_peak_en;
    cfar_mode_e cfar_mode;
    logic [2:0] cfar_gd;
    logic [4:0] cfar_td;
    logic [2:0] cfar_gr;
    logic [4:0] cfar_tr;
    logic [5:0] cfar_os_k;
    logic [15:0] cfar_alpha_d;
    logic [15:0] cfar_alpha_r;
    logic rwin_bank;
    logic dwin_bank;
    logic cal_bank;
    logic map_bank;
    logic repair_en;
    logic [7:0] repair_thresh;
    logic [5:0] repair_taper;
    logic [9:0] repair_max_burst;
    logic tdm_en;
    logic [15:0] tdm_step;
    logic [15:0] chirp_timeout;
    logic compress;  // cube in block floating point
    mimo_e mimo;
    logic [2:0] ddm_bands;  // log2 of the band count M
    logic [4:0] ddm_ambig_shift;  // ambiguity flag threshold, a power of two
    logic [NUM_TX-1:0] tx_enable;  // DDM transmitters on
    logic [NUM_TX-1:0][DDM_BAND_W-1:0] tx_band;  // DDM band of each transmitter
  } profile_t;

  // Bands below M that no enabled transmitter uses
  function automatic logic [DDM_BANDS_MAX-1:0] ddm_empty_bands(
      logic [2:0] bands_log2, logic [NUM_TX-1:0] enable,
      logic [NUM_TX-1:0][DDM_BAND_W-1:0] band);
    logic [DDM_BANDS_MAX-1:0] used;
    logic [DDM_BANDS_MAX-1:0] below_m;
    used = '0;
    for (int k = 0; k < NUM_TX; k++) begin
      if (enable[k]) used[band[k]] = 1'b1;
    end
    below_m = DDM_BANDS_MAX'((32'd1 << (32'd1 << bands_log2)) - 32'd1);
    return below_m & ~used;
  endfunction

  // COMPRESSED CUBE BLOCK, 16 CHANNELS OF ONE ROW IN ONE BEAT
  localparam int unsigned BFP_COMPONENTS = 32;  // I then Q of each channel
  localparam int unsigned BFP_MANT_W = 7;
  localparam int unsigned BFP_EXP_W = 4;
  localparam int unsigned BFP_EXP_MAX = 9;
  localparam int unsigned BFP_CHANNELS = BFP_COMPONENTS / 2;
  localparam int unsigned BFP_ENC_LATENCY = 3;  // cycles from data in to block out
  localparam int unsigned BFP_DEC_LATENCY = 1;

  typedef struct packed {
    logic [AXI_DATA_W-BFP_EXP_W-BFP_COMPONENTS*BFP_MANT_W-1:0] reserved;
    logic [BFP_COMPONENTS-1:0][BFP_MANT_W-1:0] mant;  // mant[0] is I of the first channel
    logic [BFP_EXP_W-1:0] exponent;
  } bfp_block_t;

  // PLANE BUFFER PLACE OF A COMPRESSED BLOCK
  localparam int unsigned PLANE_WORD_W = $clog2(LOOPS_MAX * NUM_RX / 2);  // word in one bank

  typedef struct packed {
    logic [1:0] pair;  // bank pair of groups 4b and 4b + 1
    logic [PLANE_WORD_W-1:0] word;
    logic [PLANE_WORD_W-1:0] next_word;  // groups 4b + 2 and 4b + 3, in the next pair
  } block_place_t;

  // Block b starts at group 4b, which lies in bank pair 2b mod 3 at word 2b / 3.
  // Both follow from the raw place of beat b, pair b mod 3 at word b / 3.
  function automatic block_place_t block_place(logic [1:0] beat_pair,
                                               logic [PLANE_WORD_W-1:0] beat_word);
    block_place_t place;
    unique case (beat_pair)
      2'd0: place.pair = 2'd0;
      2'd1: place.pair = 2'd2;
      default: place.pair = 2'd1;
    endcase
    place.word = PLANE_WORD_W'({beat_word, beat_pair == 2'd2});
    place.next_word = PLANE_WORD_W'({beat_word, beat_pair != 2'd0});
    return place;
  endfunction

  // FRAME CONTEXT OF A CUBE SLOT
  typedef struct packed {
    profile_t prof;
    logic [FRAME_W-1:0] frame;
    addr_t cube_base;
    addr_t power_base;
  } frame_ctx_t;

  // CHIRP DESCRIPTOR
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic slot;
    logic [CHIRP_W-1:0] chirp;  // loop * NUM_TX + tx
    logic [LOOP_W-1:0] loop;
    logic [TX_W-1:0] tx;
    logic [NLOG2_W-1:0] n_log2;
    logic last_chirp;  // last chirp of its frame
    err_flags_t err;
  } chirp_desc_t;

  // INGRESS TO REPAIR, ONE SAMPLE INDEX OF A CHANNEL PAIR
  typedef struct packed {
    chirp_desc_t desc;
    logic [PAIR_W-1:0] pair;
    logic [RANGE_W-1:0] index;
    logic last;  // last beat of the chirp
    logic [1:0][SUM_W-1:0] sum_i;  // chirp sums of channels 2j and 2j+1
    logic [1:0][SUM_W-1:0] sum_q;
    cplx_t [1:0] sample;  // element 0 is channel 2j
  } pair_beat_t;

  // REPAIR TO RANGE FFT
  typedef struct packed {
    chirp_desc_t desc;
    logic [PAIR_W-1:0] pair;
    logic [RANGE_W-1:0] index;
    logic last;
    cplx_t [1:0] sample;
  } lane_beat_t;

  // RANGE FFT TO CUBE WRITER
  typedef struct packed {
    chirp_desc_t desc;  // err.range_overflow valid on the last beat of a chirp
    logic [PAIR_W-1:0] pair;
    logic [RANGE_W-1:0] bin;  // natural bin index of this output
    logic last;
    cplx_t [1:0] sample;
  } bin_beat_t;

  // MEMORY PORT CLIENTS
  typedef struct packed {
    addr_t addr;
    logic [BURST_LEN_W-1:0] len;  // beats minus one
  } wr_req_t;

  typedef struct packed {
    addr_t addr;
    logic [BURST_LEN_W-1:0] len;
    logic [DEST_W-1:0] dest;  // destination beat offset of the first beat
  } rd_req_t;

  typedef struct packed {
    logic [DEST_W-1:0] dest;
    logic err;
    beat_t data;
  } rd_resp_t;

  // DOPPLER TO CFAR, ONE POWER CELL
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic slot;
    logic [RANGE_W-1:0] range;
    logic [LOOP_W-1:0] doppler;
    logic last_bin;  // last cell of the row
    logic last_row;  // row N - 1 of the frame
    logic [POWER_W-1:0] power;
  } power_beat_t;

  // DETECTIONS AND LIST TOKENS
  typedef enum logic [1:0] {
    TOKEN_START = 2'd0,
    TOKEN_ENTRY = 2'd1,
    TOKEN_END   = 2'd2
  } token_e;

  typedef struct packed {
    logic [RANGE_W-1:0] range;
    logic [LOOP_W-1:0]  doppler;
    logic [POWER_W-1:0] power;
    logic [POWER_W-1:0] noise;
  } detection_t;

  typedef struct packed {
    token_e kind;
    logic [FRAME_W-1:0] frame;
    logic slot;
    detection_t det;
    logic [15:0] dropped;  // detections past LIST_DEPTH, saturating, on TOKEN_END
    logic overflow;  // a detection was dropped, on TOKEN_END
  } det_beat_t;

  // POINT-CLOUD RECORD, 16 BYTES
  typedef struct packed {
    logic [31:0] power;
    logic [15:0] reserved;
    logic [15:0] snr;
    logic signed [ANGLE_W-1:0] elevation;
    logic signed [ANGLE_W-1:0] azimuth;
    logic [6:0] flags;
    logic peak;  // 0 first peak, 1 second peak
    logic [7:0] doppler;
    logic [5:0] reserved_range;
    logic [9:0] range;
  } record_t;

  typedef struct packed {
    token_e kind;
    logic [FRAME_W-1:0] frame;
    logic slot;
    record_t rec;
    logic [15:0] detections;  // on TOKEN_END
    logic [15:0] dropped;  // on TOKEN_END
    logic overflow;  // on TOKEN_END
  } rec_beat_t;

  // FRAME HEADER, 32 BYTES
  localparam logic [31:0] HEADER_MAGIC = 32'h4853_5253;  // "SRSH" in memory order

  typedef struct packed {
    logic [31:0] magic;
    logic [31:0] adc_saturation;
    logic [31:0] profile;  // n_log2 in [3:0], l_log2 in [7:4]
    logic [31:0] errors;
    logic [31:0] dropped;
    logic [31:0] detections;
    logic [31:0] records;
    logic [31:0] frame;
  } header_t;

  // ECC OF THE CHIRP, TILE AND PLANE MEMORIES
  localparam int unsigned NUM_ECC_MEMS = 3;
  localparam int unsigned ECC_CHIRP = 0;  // ingress chirp buffer
  localparam int unsigned ECC_TILE = 1;  // cube writer tile buffers
  localparam int unsigned ECC_PLANE = 2;  // Doppler plane buffers
  localparam int unsigned ECC_BIT_W = 8;  // bit index in a code word, check bits above the data
  localparam int unsigned ECC_ADDR_W = 20;  // bank and word of a memory
  localparam int unsigned ECC_COUNT_W = 4;  // reads of one memory in a cycle, up to 11 in the cube writer

  typedef struct packed {
    logic armed;  // flip bits in the next write, or every write while continuous
    logic continuous;
    logic two_bits;
    logic [ECC_BIT_W-1:0] bit_a;
    logic [ECC_BIT_W-1:0] bit_b;  // second bit, with two_bits
  } ecc_inject_t;

  typedef struct packed {
    logic injected;  // an armed injection was applied to a write this cycle
    logic [ECC_COUNT_W-1:0] corrected;  // reads corrected this cycle
    logic [ECC_COUNT_W-1:0] uncorrectable;  // reads with a double error this cycle
    logic [ECC_ADDR_W-1:0] addr;  // one uncorrectable word of this cycle
  } ecc_event_t;

  // INTERFERENCE REPAIR COUNTS OF A FRAME, GIVEN WITH ITS LAST CHIRP
  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic slot;
    logic [31:0] runs;  // saturating
    logic [31:0] zeroed;  // saturating
  } repair_count_t;

  // INTERFERENCE REPAIR STATE OF A CHANNEL
  localparam int unsigned REPAIR_TAPER_MAX = 32;
  localparam int unsigned REPAIR_POS_W = 6;  // taper position, REPAIR_TAPER_MAX + 1 is none
  localparam int unsigned REPAIR_MAG_W = 16;
  localparam int unsigned REPAIR_ENV_W = 24;  // envelope times repair_thresh
  localparam int unsigned REPAIR_BURST_W = 10;
  localparam int unsigned REPAIR_GAIN_W = 16;  // 32768 is one

  typedef enum logic [1:0] {
    REPAIR_NORMAL = 2'd0,
    REPAIR_BURST  = 2'd1,
    REPAIR_TRACK  = 2'd2
  } repair_mode_e;

  typedef struct packed {
    logic [REPAIR_ENV_W-1:0] env;
    repair_mode_e mode;
    logic [REPAIR_BURST_W-1:0] burst;
    logic [REPAIR_POS_W-1:0] trail;  // samples since the last zeroed one
  } repair_state_t;

endpackage
