// DOPPLER-DIVISION MIMO
localparam logic [15:0] STAGING_MIMO = STAGING + 16'h34;
localparam int unsigned NO_BAND = 99;

typedef struct {
  bit          ddm;
  int unsigned bands_log2;
  int unsigned ambig_shift;
  int unsigned band[NUM_TX];  // NO_BAND for a transmitter that is off
} band_plan_t;

typedef struct {
  profile_words_t words;
  band_plan_t     plan;
  regions_t       regions;
  bit             expected;
  string          name;
} ddm_request_t;

// Transmitters 0, 1, ... on the listed bands, the rest off
function automatic band_plan_t band_plan(int unsigned bands_log2, int unsigned used[$]);
  band_plan_t plan;
  plan.ddm         = 1'b1;
  plan.bands_log2  = bands_log2;
  plan.ambig_shift = 3;
  for (int k = 0; k < NUM_TX; k++) begin
    plan.band[k] = (k < used.size()) ? used[k] : NO_BAND;
  end
  return plan;
endfunction

// Every band below M but the listed ones, on transmitters 0, 1, ...
function automatic band_plan_t band_plan_empty(int unsigned bands_log2, int unsigned empty[$]);
  int unsigned used[$];
  for (int b = 0; b < (1 << bands_log2); b++) begin
    bit skip = 1'b0;
    foreach (empty[i]) begin
      skip |= empty[i] == b;
    end
    if (!skip) begin
      used.push_back(b);
    end
  end
  return band_plan(bands_log2, used);
endfunction

function automatic logic [2:0][31:0] plan_words(band_plan_t plan);
  logic [2:0][31:0] words;
  logic [NUM_TX-1:0][3:0] bands;
  logic [NUM_TX-1:0] enable;
  for (int k = 0; k < NUM_TX; k++) begin
    enable[k] = plan.band[k] != NO_BAND;
    bands[k]  = enable[k] ? 4'(plan.band[k]) : 4'(k);
  end
  words[0] = 32'(plan.ddm) | (32'(plan.bands_log2 & 7) << 4) | (32'(plan.ambig_shift & 31) << 8)
      | (32'(enable) << 16);
  words[1] = bands[7:0];
  words[2] = 32'(bands[11:8]);
  return words;
endfunction

// Rotation of an M-bit mask by q bands
function automatic int unsigned rotate(int unsigned mask, int unsigned q, int unsigned m);
  return ((mask >> q) | (mask << (m - q))) & ((1 << m) - 1);
endfunction

// Grant rule of a DDM frame, from the rules as written
function automatic bit reference_ddm_valid(profile_words_t words, band_plan_t plan,
                                           regions_t regions);
  longint unsigned n_log2 = words[0][3:0];
  longint unsigned l_log2 = words[0][7:4];
  longint unsigned n = longint'(1) << n_log2;
  longint unsigned l = longint'(1) << l_log2;
  longint unsigned gd = words[5][10:8];
  longint unsigned td = words[5][20:16];
  longint unsigned gr = words[5][26:24];
  longint unsigned tr = words[6][4:0];
  longint unsigned mode = words[5][5:4];
  longint unsigned range_en = words[5][1];
  longint unsigned os_k = words[6][13:8];
  longint unsigned sample_bytes = words[0][8] ? 2 : 4;
  longint unsigned start[5];
  longint unsigned stop[5];
  int unsigned     m;
  longint unsigned fold;
  int unsigned     used;
  int unsigned     empty;
  bit              ok;

  if (!plan.ddm) begin
    return reference_valid(words, regions);
  end

  // Rules shared with TDM
  ok = (n_log2 >= 7) && (n_log2 <= $clog2(RANGE_MAX));
  ok &= (l_log2 >= 5) && (l_log2 <= 8);
  ok &= (td >= 1) && (gd <= 4) && (td <= 16);
  ok &= (gr <= 4) && (tr <= 16) && (2 * (gr + tr) + 1 <= n);
  ok &= mode != 3;
  ok &= !range_en || ((tr >= 1) && (os_k >= 1) && (os_k <= 2 * tr));
  start = '{regions.cube_base[0], regions.cube_base[1], regions.power_base[0],
            regions.power_base[1], regions.ring_base};
  stop = '{start[0] + regions.cube_size, start[1] + regions.cube_size,
           start[2] + regions.power_size, start[3] + regions.power_size,
           start[4] + regions.ring_size};
  for (int k = 0; k < 5; k++) begin
    ok &= (start[k] % 4096) == 0;
    ok &= stop[k] <= (longint'(1) << 40);
    for (int j = k + 1; j < 5; j++) begin
      ok &= (stop[k] <= start[j]) || (stop[j] <= start[k]);
    end
  end
  ok &= (regions.cube_size % 4096 == 0) && (regions.power_size % 4096 == 0);
  ok &= (regions.ring_size % 32 == 0) && (regions.ring_size >= RING_MIN);

  // Band plan
  if (!(plan.bands_log2 inside {[2 : 4]})) begin
    return 1'b0;
  end
  m = 1 << plan.bands_log2;
  ok &= l_log2 >= plan.bands_log2 + 3;
  used = 0;
  for (int k = 0; k < NUM_TX; k++) begin
    if (plan.band[k] != NO_BAND) begin
      ok &= plan.band[k] < m;
      ok &= ((used >> plan.band[k]) & 1) == 0;
      used |= 1 << plan.band[k];
    end
  end
  empty = ~used & ((1 << m) - 1);
  ok &= empty != 0;
  for (int q = 1; q < m; q++) begin
    ok &= rotate(empty, q, m) != empty;
  end

  // Doppler window and spans of F = L / M
  fold = l >> plan.bands_log2;
  ok &= 2 * (gd + td) + 1 <= fold;
  ok &= n * l * NUM_RX * sample_bytes <= longint'(regions.cube_size);
  ok &= n * fold * 4 <= longint'(regions.power_size);
  return ok;
endfunction

// Profile of the DDM tests: N, L and a Doppler window of 2 * (gd + td) + 1
function automatic profile_words_t ddm_profile(int unsigned n_log2, int unsigned l_log2,
                                               int unsigned gd, int unsigned td,
                                               bit compress = 1'b0);
  profile_words_t words;
  words = make_profile(n_log2, l_log2, 4'h0, 11);
  words[0] |= 32'(compress) << 8;
  words[5] = (words[5] & ~32'h001F_0700) | (32'(gd) << 8) | (32'(td) << 16);
  return words;
endfunction

// Regions whose cube and power map hold exactly one DDM frame
function automatic regions_t ddm_regions(int unsigned n_log2, int unsigned l_log2,
                                         int unsigned bands_log2, bit compress = 1'b0,
                                         int signed cube_extra = 0, int signed power_extra = 0);
  regions_t    regions;
  longint      cube_span;
  longint      power_span;
  regions    = make_regions();
  cube_span  = longint'(NUM_RX * (compress ? 2 : 4)) << (n_log2 + l_log2);
  power_span = longint'(4) << (n_log2 + l_log2 - bands_log2);
  regions.cube_size = 32'(cube_span + cube_extra);
  regions.power_size = 32'(power_span + power_extra);
  return regions;
endfunction

function automatic ddm_request_t ddm_request(profile_words_t words, band_plan_t plan,
                                             regions_t regions, bit expected, string name);
  return '{words, plan, regions, expected, name};
endfunction

task automatic configure_ddm(profile_words_t words, band_plan_t plan, regions_t regions);
  logic [2:0][31:0] mimo;
  mimo = plan_words(plan);
  write_ok(CTRL, 32'h0);
  write_regions(regions);
  write_staging(words);
  for (int k = 0; k < 3; k++) begin
    write_ok(STAGING_MIMO + 16'(4 * k), mimo[k]);
  end
  write_ok(CTRL, CTRL_ENABLE | CTRL_COMMIT);
endtask

task automatic expect_ddm_request(ddm_request_t request);
  bit               granted;
  bit               slot;
  logic [15:0]      number;
  profile_t         prof;
  logic [31:0]      dropped;
  logic [2:0][31:0] mimo;
  string            what;

  what = request.name;
  mimo = plan_words(request.plan);
  check_eq(reference_ddm_valid(request.words, request.plan, request.regions), request.expected,
           {what, ": reference rule"});
  read_value(FRAMES_DROPPED, dropped);
  configure_ddm(request.words, request.plan, request.regions);
  pulse_start(granted, slot, number, prof);
  check_eq(granted, request.expected, {what, ": grant"});
  if (granted) begin
    check_eq(prof.mimo, mimo[0][0], {what, ": mode of the frame"});
    check_eq(prof.ddm_bands, mimo[0][6:4], {what, ": band count of the frame"});
    check_eq(prof.ddm_ambig_shift, mimo[0][12:8], {what, ": ambiguity shift of the frame"});
    check_eq(prof.tx_enable, mimo[0][27:16], {what, ": transmitters of the frame"});
    check_eq(prof.tx_band, {mimo[2][15:0], mimo[1]}, {what, ": bands of the frame"});
    sample();
    check_eq(ctx[slot].prof, prof, {what, ": slot context"});
    drain_slot(slot);
    read_expect(FRAMES_DROPPED, dropped);
    read_expect(ERR_STATUS, 32'(1) << ERR_ABORT_EARLY_START);
  end else begin
    read_expect(FRAMES_DROPPED, dropped + 1);
    read_expect(ERR_STATUS, 32'(1) << ERR_INVALID);
  end
  write_ok(ERR_STATUS, '1);
  write_ok(IRQ_STATUS, '1);
endtask

task automatic test_ddm();
  ddm_request_t   requests[$];
  profile_words_t words;
  band_plan_t     plan;
  regions_t       regions;
  int unsigned    l_log2;
  int unsigned    used[$];
  int unsigned    none[$];
  string          at;

  reset_dut();
  write_ok(IRQ_ENABLE, 32'h0);

  // Every rule at M = 4, 8 and 16, each at F = 8
  for (int bands_log2 = 2; bands_log2 <= 4; bands_log2++) begin
    l_log2  = bands_log2 + 3;
    at      = $sformatf("M = %0d", 1 << bands_log2);
    words   = ddm_profile(7, l_log2, 1, 2);
    regions = ddm_regions(7, l_log2, bands_log2);

    // One band empty, the highest
    used.delete();
    for (int b = 0; b < (1 << bands_log2) - 1 && b < NUM_TX - 1; b++) begin
      used.push_back(b);
    end
    plan = band_plan(bands_log2, used);
    requests.push_back(ddm_request(words, plan, regions, 1'b1, {at, ", bands 0 up"}));

    // Band count outside 2 to 4
    plan.bands_log2 = (bands_log2 == 2) ? 1 : 5;
    requests.push_back(ddm_request(words, plan, regions, 1'b0, {at, ", band count field"}));
    plan.bands_log2 = bands_log2;

    // Fold of 4 chirps
    requests.push_back(ddm_request(ddm_profile(7, l_log2 - 1, 1, 1), plan,
                                   ddm_regions(7, l_log2 - 1, bands_log2), 1'b0,
                                   {at, ", F = 4"}));
    requests.push_back(ddm_request(ddm_profile(7, l_log2 + 1, 1, 2), plan,
                                   ddm_regions(7, l_log2 + 1, bands_log2), 1'b1,
                                   {at, ", F = 16"}));

    // An enabled transmitter on band M. The band fields of transmitters that
    // are off run from 0 to 11, so the accepted plans of M = 4 and 8 also hold
    // bands at or above M and bands taken twice on transmitters that are off.
    if (bands_log2 < 4) begin
      plan.band[NUM_TX-1] = 1 << bands_log2;
      requests.push_back(ddm_request(words, plan, regions, 1'b0, {at, ", band M"}));
      plan.band[NUM_TX-1] = 15;
      requests.push_back(ddm_request(words, plan, regions, 1'b0, {at, ", band 15"}));
      plan.band[NUM_TX-1] = NO_BAND;
    end

    // Two enabled transmitters on one band
    plan.band[NUM_TX-1] = 0;
    requests.push_back(ddm_request(words, plan, regions, 1'b0, {at, ", band 0 twice"}));
    plan.band[NUM_TX-1] = NO_BAND;

    // No transmitter enabled
    requests.push_back(ddm_request(words, band_plan(bands_log2, none), regions, 1'b0,
                                   {at, ", no transmitter"}));

    // CFAR Doppler window against F: 7 and 9 cells at F = 8
    requests.push_back(ddm_request(ddm_profile(7, l_log2, 0, 3), band_plan(bands_log2, used),
                                   regions, 1'b1, {at, ", Doppler window 7"}));
    requests.push_back(ddm_request(ddm_profile(7, l_log2, 0, 4), band_plan(bands_log2, used),
                                   regions, 1'b0, {at, ", Doppler window 9"}));

    // Cube and power map sizes, raw and compressed
    requests.push_back(ddm_request(ddm_profile(8, l_log2, 1, 2), band_plan(bands_log2, used),
                                   ddm_regions(8, l_log2, bands_log2, 1'b0, -4096), 1'b0,
                                   {at, ", cube 4 KiB short"}));
    requests.push_back(ddm_request(ddm_profile(8, l_log2, 1, 2), band_plan(bands_log2, used),
                                   ddm_regions(8, l_log2, bands_log2, 1'b0, 0, -4096), 1'b0,
                                   {at, ", power map 4 KiB short"}));
    requests.push_back(ddm_request(ddm_profile(8, l_log2, 1, 2), band_plan(bands_log2, used),
                                   ddm_regions(8, l_log2, bands_log2), 1'b1,
                                   {at, ", N = 256, exact regions"}));
    requests.push_back(ddm_request(ddm_profile(8, l_log2, 1, 2, 1'b1),
                                   band_plan(bands_log2, used),
                                   ddm_regions(8, l_log2, bands_log2, 1'b1), 1'b1,
                                   {at, ", N = 256 compressed, exact regions"}));
    requests.push_back(ddm_request(ddm_profile(8, l_log2, 1, 2, 1'b1),
                                   band_plan(bands_log2, used),
                                   ddm_regions(8, l_log2, bands_log2, 1'b1, -4096), 1'b0,
                                   {at, ", N = 256 compressed, cube 4 KiB short"}));
    requests.push_back(ddm_request(ddm_profile(8, l_log2, 1, 2), band_plan(bands_log2, used),
                                   ddm_regions(8, l_log2, bands_log2, 1'b1), 1'b0,
                                   {at, ", N = 256 raw, compressed cube size"}));
  end

  // Every band used
  requests.push_back(ddm_request(ddm_profile(7, 5, 1, 2), band_plan(2, {0, 1, 2, 3}),
                                 ddm_regions(7, 5, 2), 1'b0, "M = 4, every band used"));
  requests.push_back(ddm_request(ddm_profile(7, 6, 1, 2), band_plan(3, {7, 6, 5, 4, 3, 2, 1, 0}),
                                 ddm_regions(7, 6, 3), 1'b0, "M = 8, every band used"));

  // Empty-band masks equal to a rotation of themselves, and near ones that are not
  words = ddm_profile(7, 7, 1, 2);
  regions = ddm_regions(7, 7, 4);
  requests.push_back(ddm_request(words, band_plan_empty(4, {3, 7, 11, 15}), regions, 1'b0,
                                 "M = 16, empty 3 7 11 15"));
  requests.push_back(ddm_request(words, band_plan_empty(4, {0, 2, 8, 10}), regions, 1'b0,
                                 "M = 16, empty 0 2 8 10"));
  requests.push_back(ddm_request(words, band_plan_empty(4, {0, 2, 8, 11}), regions, 1'b1,
                                 "M = 16, empty 0 2 8 11"));
  requests.push_back(ddm_request(words, band_plan_empty(4, {0, 5, 10, 15}), regions, 1'b1,
                                 "M = 16, empty 0 5 10 15"));
  requests.push_back(ddm_request(words, band_plan_empty(4, {3, 7, 11, 14}), regions, 1'b1,
                                 "M = 16, empty 3 7 11 14"));
  requests.push_back(ddm_request(words, band_plan_empty(4, {0, 1, 2, 3, 8, 9, 10, 11}), regions,
                                 1'b0, "M = 16, empty 0 to 3 and 8 to 11"));
  requests.push_back(ddm_request(words, band_plan_empty(4, {0, 1, 2, 3, 8, 9, 10}), regions,
                                 1'b1, "M = 16, empty 0 to 3 and 8 to 10"));
  words = ddm_profile(7, 6, 1, 2);
  regions = ddm_regions(7, 6, 3);
  requests.push_back(ddm_request(words, band_plan_empty(3, {1, 3, 5, 7}), regions, 1'b0,
                                 "M = 8, empty 1 3 5 7"));
  requests.push_back(ddm_request(words, band_plan_empty(3, {2, 6}), regions, 1'b0,
                                 "M = 8, empty 2 6"));
  requests.push_back(ddm_request(words, band_plan_empty(3, {2, 5}), regions, 1'b1,
                                 "M = 8, empty 2 5"));
  words = ddm_profile(7, 5, 1, 2);
  regions = ddm_regions(7, 5, 2);
  requests.push_back(ddm_request(words, band_plan(2, {0, 2}), regions, 1'b0,
                                 "M = 4, bands 0 and 2 used"));
  requests.push_back(ddm_request(words, band_plan(2, {2, 0}), regions, 1'b0,
                                 "M = 4, bands 2 and 0 used"));
  requests.push_back(ddm_request(words, band_plan(2, {0, 1}), regions, 1'b1,
                                 "M = 4, bands 0 and 1 used"));
  requests.push_back(ddm_request(words, band_plan(2, {3}), regions, 1'b1,
                                 "M = 4, band 3 alone"));

  // A TDM frame ignores the DDM fields, and checks its own sizes
  plan = band_plan(7, {0, 0, 0, 15});
  plan.ddm = 1'b0;
  requests.push_back(ddm_request(make_profile(7, 5, 4'h0, 3), plan, make_regions(), 1'b1,
                                 "TDM, invalid DDM fields"));
  requests.push_back(ddm_request(make_profile(7, 5, 4'h0, 3), plan, ddm_regions(7, 5, 2),
                                 1'b0, "TDM, regions of a DDM frame"));
  requests.push_back(ddm_request(ddm_profile(7, 5, 0, 4), plan, make_regions(), 1'b1,
                                 "TDM, Doppler window 9 at L = 32"));

  foreach (requests[i]) begin
    expect_ddm_request(requests[i]);
  end

  // Two reasons for one frame
  words = ddm_profile(7, 5, 1, 2);
  regions = ddm_regions(7, 5, 2);
  begin
    bit          granted;
    bit          slot;
    logic [15:0] number;
    profile_t    prof;
    configure_ddm(words, band_plan(2, {0, 2}), regions);
    write_ok(CTRL, 32'h0);
    pulse_start(granted, slot, number, prof);
    check(!granted, "symmetric mask while disabled: grant");
    read_expect(ERR_STATUS, (32'(1) << ERR_INVALID) | (32'(1) << ERR_DISABLED));
    read_expect(FRAMES_DROPPED, 32'(requests.size() - count_granted(requests) + 1));
  end
endtask

function automatic int unsigned count_granted(ddm_request_t requests[$]);
  int unsigned granted = 0;
  foreach (requests[i]) begin
    granted += requests[i].expected;
  end
  return granted;
endfunction
