// ============================================================================
// tb_scen_esums.svh : clamp of Ex and Ey to the 16-bit signed range
// ============================================================================

// The calibration stays at its reset value, which passes raw values up to 1022
// unchanged, so the testbench sums the arrays it sends to get Ex and Ey.

localparam int ESUMS_MAX = 32767;
localparam int ESUMS_MIN = -32768;
localparam int ESUMS_LAYER_MAX = int'(ET_SAT) - 1;  // 1022, the largest unsaturated value
localparam int ESUMS_TOWER_MAX = 2 * ESUMS_LAYER_MAX;  // 2044
localparam int ESUMS_GROUP = 7;  // pure columns of one direction in the spread table
localparam int ESUMS_PATTERNS_SPREAD = 15;
localparam int ESUMS_PATTERNS_FULL = 4;
localparam int ESUMS_RANDOM = 8;
localparam int ESUMS_HOLD = 2;
localparam int ESUMS_SEVERAL = 4;
localparam int ESUMS_EX_SLOT = OUT_SUM_SLOT + 1;
localparam int ESUMS_FLAG_SLOT = OUT_SUM_SLOT + 2;

typedef struct {
  string  name;
  int     data_bcn;
  longint data_orbit;
  longint ex_full;
  longint ey_full;
  bit     partial_past;
  bit     tower_sat;
} esums_crossing_t;

esums_crossing_t esums_sent            [$];

// Crossings per class, from the testbench computation of the sums
int              esums_ex_high;
int              esums_ex_low;
int              esums_ey_high;
int              esums_ey_low;
int              esums_ex_top_edge;
int              esums_ex_bottom_edge;
int              esums_ey_top_edge;
int              esums_ey_bottom_edge;
int              esums_ex_high_bits;
int              esums_ex_low_bits;
int              esums_ey_high_bits;
int              esums_ey_low_bits;
int              esums_partial_past;
int              esums_flags_seen      [4];
longint          esums_ex_largest;
longint          esums_ex_smallest;
longint          esums_ey_largest;
longint          esums_ey_smallest;

// ----------------------------------------------------------------------------
// COS and SIN tables
// ----------------------------------------------------------------------------
// Four groups of eight columns: seven pure columns (+Ex, +Ey, -Ex, -Ey, with
// coefficient 2047 or -2048) and one mixed column of both signs at +-1448
function automatic void esums_table_spread();
  int mixed_cos[4];
  int mixed_sin[4];
  mixed_cos = '{1448, -1448, -1448, 1448};
  mixed_sin = '{1448, 1448, -1448, -1448};
  for (int group = 0; group < 4; group++) begin
    for (int k = 0; k < ESUMS_GROUP; k++) begin
      esums_cos[8*group+k] = 0;
      esums_sin[8*group+k] = 0;
      case (group)
        0: esums_cos[8*group+k] = 2047;
        1: esums_sin[8*group+k] = 2047;
        2: esums_cos[8*group+k] = -2048;
        default: esums_sin[8*group+k] = -2048;
      endcase
    end
    esums_cos[8*group+ESUMS_GROUP] = mixed_cos[group];
    esums_sin[8*group+ESUMS_GROUP] = mixed_sin[group];
  end
endfunction

// Every column at the extremes of the coefficient range, so that the products
// reach the largest magnitudes the specification allows (-2048 * 32 * 32704 and
// 2047 * 32 * 32704 at the default build). The mirrored table swaps the signs.
function automatic void esums_table_full(bit mirrored);
  for (int column = 0; column < CORE_PHI; column++) begin
    esums_cos[column] = mirrored ? 2047 : -2048;
    esums_sin[column] = mirrored ? -2048 : 2047;
  end
endfunction

task automatic esums_write_table();
  for (int column = 0; column < CORE_PHI; column++) begin
    reg_write(TRIG_BASE + REG_ADDR_W'(8 * column), 32'(esums_cos[column]));
    reg_write(TRIG_BASE + REG_ADDR_W'(8 * column + 4), 32'(esums_sin[column]));
  end
endtask

// ----------------------------------------------------------------------------
// Tower arrays
// ----------------------------------------------------------------------------
// Spread the energy over the core towers of columns first to first + count - 1,
// each tower taking up to 2044 (EM first, up to 1022 per layer)
function automatic void esums_fill(int first, int count, longint energy);
  int total;
  for (int column = first; column < first + count && energy > 0; column++) begin
    for (int row = 0; row < CORE_ETA && energy > 0; row++) begin
      total = (energy > ESUMS_TOWER_MAX) ? ESUMS_TOWER_MAX : int'(energy);
      phy.em[HALO+row][HALO+column]  = RAW_W'((total > ESUMS_LAYER_MAX) ? ESUMS_LAYER_MAX : total);
      phy.had[HALO+row][HALO+column] = RAW_W'((total > ESUMS_LAYER_MAX) ? total - ESUMS_LAYER_MAX : 0);
      energy -= total;
    end
  end
  if (energy != 0) fail($sformatf("esums pattern: %0d left over in columns %0d to %0d", energy,
                                  first, first + count - 1));
endfunction

// Largest unsaturated towers in every halo position, which the sums must leave out
function automatic void esums_halo_full();
  for (int eta = 0; eta < ETA; eta++) begin
    for (int phi = 0; phi < PHI; phi++) begin
      if (eta < HALO || eta >= HALO + CORE_ETA || phi < HALO || phi >= HALO + CORE_PHI) begin
        phy.em[eta][phi]  = RAW_W'(ESUMS_LAYER_MAX);
        phy.had[eta][phi] = RAW_W'(ESUMS_LAYER_MAX);
      end
    end
  end
endfunction

// Directed arrays of the spread table. Group starts: +Ex 0, +Ey 8, -Ex 16,
// -Ey 24, and the mixed columns 7, 15, 23, 31. The scalar sums S below are
// before the shift; 2^26 = 32768 * 2048.
function automatic string esums_spread_pattern(int index);
  corner_clear();
  case (index)
    0: begin
      // S = 2047 * 34817 - 2048 * 2032 = 2^26 - 1 on both: 32767, the top edge
      esums_fill(0, ESUMS_GROUP, 34817);
      esums_fill(16, ESUMS_GROUP, 2032);
      esums_fill(8, ESUMS_GROUP, 34817);
      esums_fill(24, ESUMS_GROUP, 2032);
      esums_halo_full();
      return "top edge, halo full";
    end
    1: begin
      // S = 2047 * 34816 - 2048 * 2031 = 2^26: 32768, one past the top
      esums_fill(0, ESUMS_GROUP, 34816);
      esums_fill(16, ESUMS_GROUP, 2031);
      esums_fill(8, ESUMS_GROUP, 34816);
      esums_fill(24, ESUMS_GROUP, 2031);
      return "one past the top";
    end
    2: begin
      // S = -2048 * 32768 = -2^26: -32768, the bottom edge
      esums_fill(16, ESUMS_GROUP, 32768);
      esums_fill(24, ESUMS_GROUP, 32768);
      esums_halo_full();
      return "bottom edge, halo full";
    end
    3: begin
      // S = 2047 - 2048 * 32769 = -2^26 - 1: -32769 after the arithmetic shift
      esums_fill(0, ESUMS_GROUP, 1);
      esums_fill(16, ESUMS_GROUP, 32769);
      esums_fill(8, ESUMS_GROUP, 1);
      esums_fill(24, ESUMS_GROUP, 32769);
      return "one past the bottom";
    end
    4: begin
      // S = 2047 - 2048 * 32768 = -2^26 + 2047: -32768 only by the floor of the shift
      esums_fill(0, ESUMS_GROUP, 1);
      esums_fill(16, ESUMS_GROUP, 32768);
      esums_fill(8, ESUMS_GROUP, 1);
      esums_fill(24, ESUMS_GROUP, 32768);
      return "bottom edge by the floor";
    end
    5: begin
      esums_fill(0, ESUMS_GROUP, ESUMS_GROUP * CORE_ETA * ESUMS_TOWER_MAX);
      esums_fill(24, ESUMS_GROUP, ESUMS_GROUP * CORE_ETA * ESUMS_TOWER_MAX);
      return "+Ex and -Ey groups full";
    end
    6: begin
      esums_fill(16, ESUMS_GROUP, ESUMS_GROUP * CORE_ETA * ESUMS_TOWER_MAX);
      esums_fill(8, ESUMS_GROUP, ESUMS_GROUP * CORE_ETA * ESUMS_TOWER_MAX);
      return "-Ex and +Ey groups full";
    end
    7: begin
      // Both signed partial sums far past the range, the totals 951 and -1049
      esums_fill(0, ESUMS_GROUP, 100000);
      esums_fill(16, ESUMS_GROUP, 99000);
      esums_fill(8, ESUMS_GROUP, 99000);
      esums_fill(24, ESUMS_GROUP, 100000);
      return "partial sums past the range, totals inside";
    end
    8: begin
      esums_fill(0, ESUMS_GROUP, 40000);
      esums_fill(24, ESUMS_GROUP, 70000);
      return "+Ex 39980, -Ey -70000";
    end
    9: begin
      esums_fill(16, ESUMS_GROUP, 40000);
      esums_fill(8, ESUMS_GROUP, 50000);
      return "-Ex -40000, +Ey 49975";
    end
    10: begin
      // 65667 and -65600 wrap to 131 and -64 in 16 bits
      esums_fill(0, ESUMS_GROUP, 65700);
      esums_fill(24, ESUMS_GROUP, 65600);
      return "+Ex 65667, -Ey -65600";
    end
    11: begin
      esums_fill(7, 1, CORE_ETA * ESUMS_TOWER_MAX);
      esums_fill(31, 1, CORE_ETA * ESUMS_TOWER_MAX);
      return "mixed columns, +Ex";
    end
    12: begin
      esums_fill(15, 1, CORE_ETA * ESUMS_TOWER_MAX);
      esums_fill(23, 1, CORE_ETA * ESUMS_TOWER_MAX);
      return "mixed columns, -Ex";
    end
    13: begin
      esums_fill(7, 1, CORE_ETA * ESUMS_TOWER_MAX);
      esums_fill(15, 1, CORE_ETA * ESUMS_TOWER_MAX);
      esums_fill(8, ESUMS_GROUP, 20000);
      return "mixed columns, +Ey";
    end
    default: begin
      esums_fill(23, 1, CORE_ETA * ESUMS_TOWER_MAX);
      esums_fill(31, 1, CORE_ETA * ESUMS_TOWER_MAX);
      esums_fill(24, ESUMS_GROUP, 20000);
      esums_fill(0, ESUMS_GROUP, 20000);
      return "mixed columns, -Ey";
    end
  endcase
endfunction

// Random towers, each group of columns with its own occupancy and top value
function automatic string esums_random_pattern();
  int occ[4];
  int top[4];
  corner_clear();
  for (int group = 0; group < 4; group++) begin
    occ[group] = $urandom_range(256, 0);
    top[group] = $urandom_range(1, 0) ? ESUMS_LAYER_MAX : $urandom_range(ESUMS_LAYER_MAX, 1);
  end
  for (int eta = 0; eta < ETA; eta++) begin
    for (int phi = 0; phi < PHI; phi++) begin
      int group;
      group = ((phi - HALO + PHI) % PHI) / 8 % 4;
      if ($urandom_range(255, 0) < occ[group]) begin
        phy.em[eta][phi]  = RAW_W'($urandom_range(top[group], 0));
        phy.had[eta][phi] = RAW_W'($urandom_range(top[group], 0));
      end
    end
  end
  return "random";
endfunction

// The full tables: the whole core at one level. With COS -2048 and SIN 2047
// a core total E gives Ex = -E and Ey = E - ceil(E / 2048), and the mirrored
// table swaps the two.
function automatic string esums_full_pattern(int index);
  corner_clear();
  case (index)
    0: begin
      corner_block(0, 0, ETA, PHI, RAW_W'(ESUMS_LAYER_MAX), RAW_W'(ESUMS_LAYER_MAX));
      return "every tower 2044";
    end
    1: begin
      esums_fill(0, CORE_PHI, 32768);
      return "core total 32768, -E at the bottom edge";
    end
    2: begin
      esums_fill(0, CORE_PHI, 32784);
      return "core total 32784, the other sum at the top edge";
    end
    default: begin
      esums_fill(0, CORE_PHI, 32785);
      return "core total 32785, both sums past the range";
    end
  endcase
endfunction

// ----------------------------------------------------------------------------
// Expected sums of the arrays held by the PHY model
// ----------------------------------------------------------------------------
// Reset calibration: a raw value below 1023 passes unchanged
function automatic void esums_column_sums(output longint column_sum[CORE_PHI],
                                          output bit tower_sat);
  tower_sat = 0;
  for (int column = 0; column < CORE_PHI; column++) begin
    column_sum[column] = 0;
    for (int row = 0; row < CORE_ETA; row++) begin
      column_sum[column] += longint'(phy.em[HALO+row][HALO+column]) +
          longint'(phy.had[HALO+row][HALO+column]);
      if (phy.em[HALO+row][HALO+column] == ET_SAT || phy.had[HALO+row][HALO+column] == ET_SAT)
        tower_sat = 1;
    end
  end
endfunction

function automatic void esums_record(string name);
  esums_crossing_t entry;
  longint          column_sum [CORE_PHI];
  longint          sx;
  longint          sy;
  longint          positive_x;
  longint          negative_x;
  longint          positive_y;
  longint          negative_y;
  sx         = 0;
  sy         = 0;
  positive_x = 0;
  negative_x = 0;
  positive_y = 0;
  negative_y = 0;
  esums_column_sums(column_sum, entry.tower_sat);
  for (int column = 0; column < CORE_PHI; column++) begin
    sx += longint'(esums_cos[column]) * column_sum[column];
    sy += longint'(esums_sin[column]) * column_sum[column];
    if (esums_cos[column] > 0) positive_x += longint'(esums_cos[column]) * column_sum[column];
    else negative_x += longint'(esums_cos[column]) * column_sum[column];
    if (esums_sin[column] > 0) positive_y += longint'(esums_sin[column]) * column_sum[column];
    else negative_y += longint'(esums_sin[column]) * column_sum[column];
  end
  entry.name       = name;
  entry.data_bcn   = timing.data_bcn;
  entry.data_orbit = timing.data_orbit;
  entry.ex_full    = sx >>> TRIG_SHIFT;
  entry.ey_full    = sy >>> TRIG_SHIFT;
  entry.partial_past = esums_in_range(entry.ex_full) && esums_in_range(entry.ey_full) &&
      (!esums_in_range(positive_x >>> TRIG_SHIFT) || !esums_in_range(negative_x >>> TRIG_SHIFT) ||
       !esums_in_range(positive_y >>> TRIG_SHIFT) || !esums_in_range(negative_y >>> TRIG_SHIFT));
  esums_sent.push_back(entry);
endfunction

function automatic bit esums_in_range(longint value);
  return value >= ESUMS_MIN && value <= ESUMS_MAX;
endfunction

function automatic longint esums_clamp(longint value);
  if (value > ESUMS_MAX) return ESUMS_MAX;
  if (value < ESUMS_MIN) return ESUMS_MIN;
  return value;
endfunction

// ----------------------------------------------------------------------------
// Driving: each array is changed at a falling edge, so every crossing started
// at the rising edges after it is built from it
// ----------------------------------------------------------------------------
task automatic esums_drive(bit full_table);
  int    index;
  int    held;
  int    count;
  int    hold;
  string name;
  count = full_table ? ESUMS_PATTERNS_FULL : ESUMS_PATTERNS_SPREAD + ESUMS_RANDOM;
  index = 0;
  held  = 0;
  @(negedge clk_i);
  phy.hold_towers = 1;
  name = full_table ? esums_full_pattern(0) : esums_spread_pattern(0);
  while (index < count) begin
    @(negedge clk_i);
    if (!timing.crossing_start) continue;
    esums_record(name);
    held++;
    hold = (!full_table && index >= ESUMS_PATTERNS_SPREAD) ? 1 : ESUMS_HOLD;
    if (held == hold) begin
      index++;
      held = 0;
      if (index < count) begin
        if (full_table) name = esums_full_pattern(index);
        else if (index < ESUMS_PATTERNS_SPREAD) name = esums_spread_pattern(index);
        else name = esums_random_pattern();
      end
    end
  end
  corner_clear();
  phy.hold_towers = 0;
endtask

// ----------------------------------------------------------------------------
// Output frames against the testbench sums, and the count of each direction
// ----------------------------------------------------------------------------
function automatic void esums_check_frames(int first);
  int               found;
  logic      [31:0] sums_slot;
  logic      [31:0] flags_slot;
  logic      [15:0] ex_seen;
  logic      [15:0] ey_seen;
  logic      [15:0] ex_want;
  logic      [15:0] ey_want;
  logic      [ 1:0] flags_seen;
  logic      [ 1:0] flags_want;
  out_frame_t       frame;
  for (int i = first; i < esums_sent.size(); i++) begin
    found = gt.find_recent(esums_sent[i].data_bcn, esums_sent[i].data_orbit, frame);
    if (found == 0) begin
      fail($sformatf("esums: no output frame for data BCN %0d orbit %0d (%s)",
                     esums_sent[i].data_bcn, esums_sent[i].data_orbit, esums_sent[i].name));
      continue;
    end
    sums_slot  = gt.frame_slot(frame, ESUMS_EX_SLOT);
    flags_slot = gt.frame_slot(frame, ESUMS_FLAG_SLOT);
    ex_seen    = sums_slot[15:0];
    ey_seen    = sums_slot[31:16];
    flags_seen = flags_slot[3:2];
    if (esums_sent[i].ex_full > ESUMS_MAX && flags_seen[0]) esums_flags_seen[0]++;
    if (esums_sent[i].ex_full < ESUMS_MIN && flags_seen[0]) esums_flags_seen[1]++;
    if (esums_sent[i].ey_full > ESUMS_MAX && flags_seen[1]) esums_flags_seen[2]++;
    if (esums_sent[i].ey_full < ESUMS_MIN && flags_seen[1]) esums_flags_seen[3]++;
    ex_want    = 16'(esums_clamp(esums_sent[i].ex_full));
    ey_want    = 16'(esums_clamp(esums_sent[i].ey_full));
    flags_want = {!esums_in_range(esums_sent[i].ey_full) || esums_sent[i].tower_sat,
                  !esums_in_range(esums_sent[i].ex_full) || esums_sent[i].tower_sat};
    note($sformatf(
         "esums: data BCN %0d orbit %0d %s: Ex %0d Ey %0d, expected %04x %04x flags Ey,Ex %b, seen %04x %04x flags %b",
         esums_sent[i].data_bcn, esums_sent[i].data_orbit, esums_sent[i].name,
         esums_sent[i].ex_full, esums_sent[i].ey_full, ex_want, ey_want, flags_want, ex_seen,
         ey_seen, flags_seen));
    if (ex_seen !== ex_want || ey_seen !== ey_want || flags_seen !== flags_want) begin
      fail($sformatf(
           "esums: data BCN %0d orbit %0d (%s): Ex %04x Ey %04x flags Ey,Ex %b, expected %04x %04x %b",
           esums_sent[i].data_bcn, esums_sent[i].data_orbit, esums_sent[i].name, ex_seen,
           ey_seen, flags_seen, ex_want, ey_want, flags_want));
    end
  end
endfunction

// A clamp direction counts its crossings, and those whose unclamped low 16 bits
// differ from the clamped value (a design without the clamp would show them)
function automatic void esums_count(bit spread_table);
  longint tower_energy;
  longint top;
  longint bottom;
  esums_ex_largest  = ESUMS_MIN;
  esums_ex_smallest = ESUMS_MAX;
  esums_ey_largest  = ESUMS_MIN;
  esums_ey_smallest = ESUMS_MAX;
  foreach (esums_sent[i]) begin
    longint ex;
    longint ey;
    bit     ex_bits;
    bit     ey_bits;
    ex = esums_sent[i].ex_full;
    ey = esums_sent[i].ey_full;
    if (esums_sent[i].tower_sat) fail($sformatf("esums: saturated core tower in %s", esums_sent[i].name));
    ex_bits = 16'(ex) != 16'(esums_clamp(ex));
    ey_bits = 16'(ey) != 16'(esums_clamp(ey));
    if (ex > ESUMS_MAX) begin
      esums_ex_high++;
      esums_ex_high_bits += ex_bits;
    end
    if (ex < ESUMS_MIN) begin
      esums_ex_low++;
      esums_ex_low_bits += ex_bits;
    end
    if (ey > ESUMS_MAX) begin
      esums_ey_high++;
      esums_ey_high_bits += ey_bits;
    end
    if (ey < ESUMS_MIN) begin
      esums_ey_low++;
      esums_ey_low_bits += ey_bits;
    end
    esums_ex_top_edge    += (ex == ESUMS_MAX);
    esums_ex_bottom_edge += (ex == ESUMS_MIN);
    esums_ey_top_edge    += (ey == ESUMS_MAX);
    esums_ey_bottom_edge += (ey == ESUMS_MIN);
    esums_partial_past   += esums_sent[i].partial_past;
    if (ex > esums_ex_largest) esums_ex_largest = ex;
    if (ex < esums_ex_smallest) esums_ex_smallest = ex;
    if (ey > esums_ey_largest) esums_ey_largest = ey;
    if (ey < esums_ey_smallest) esums_ey_smallest = ey;
  end
  note($sformatf(
       "esums: %0d crossings; Ex above 32767 %0d (%0d with other low bits), below -32768 %0d (%0d)",
       esums_sent.size(), esums_ex_high, esums_ex_high_bits, esums_ex_low, esums_ex_low_bits));
  note($sformatf(
       "esums: Ey above 32767 %0d (%0d with other low bits), below -32768 %0d (%0d)",
       esums_ey_high, esums_ey_high_bits, esums_ey_low, esums_ey_low_bits));
  note($sformatf(
       "esums: edges Ex 32767 %0d, Ex -32768 %0d, Ey 32767 %0d, Ey -32768 %0d; partial sums past the range with totals inside %0d",
       esums_ex_top_edge, esums_ex_bottom_edge, esums_ey_top_edge, esums_ey_bottom_edge,
       esums_partial_past));
  note($sformatf(
       "esums: clamp flags seen set on Ex above %0d, Ex below %0d, Ey above %0d, Ey below %0d crossings",
       esums_flags_seen[0], esums_flags_seen[1], esums_flags_seen[2], esums_flags_seen[3]));
  esums_require("Ex above 32767", esums_ex_high, esums_ex_high_bits, esums_flags_seen[0]);
  esums_require("Ex below -32768", esums_ex_low, esums_ex_low_bits, esums_flags_seen[1]);
  esums_require("Ey above 32767", esums_ey_high, esums_ey_high_bits, esums_flags_seen[2]);
  esums_require("Ey below -32768", esums_ey_low, esums_ey_low_bits, esums_flags_seen[3]);
  if (esums_ex_top_edge == 0 || esums_ex_bottom_edge == 0 || esums_ey_top_edge == 0 ||
      esums_ey_bottom_edge == 0)
    fail("esums: an edge of the range was never hit exactly");
  if (spread_table && esums_partial_past == 0)
    fail("esums: no crossing with partial sums past the range");

  // Every core tower at 2044 under both full tables
  tower_energy = longint'(CORE_ETA) * CORE_PHI * ESUMS_TOWER_MAX;
  top          = (2047 * tower_energy) >>> TRIG_SHIFT;
  bottom       = (-2048 * tower_energy) >>> TRIG_SHIFT;
  note($sformatf("esums: Ex from %0d to %0d, Ey from %0d to %0d, extremes %0d and %0d",
                 esums_ex_smallest, esums_ex_largest, esums_ey_smallest, esums_ey_largest, bottom,
                 top));
  if (esums_ex_largest != top || esums_ey_largest != top || esums_ex_smallest != bottom ||
      esums_ey_smallest != bottom)
    fail("esums: an extreme of Ex or Ey was not reached");
endfunction

function automatic void esums_require(string direction, int crossings, int with_bits,
                                      int flags_set);
  if (crossings < ESUMS_SEVERAL)
    fail($sformatf("esums: %s on %0d crossings, at least %0d required", direction, crossings,
                   ESUMS_SEVERAL));
  if (with_bits == 0)
    fail($sformatf("esums: %s never with unclamped low bits that differ from the clamp", direction));
  if (flags_set != crossings)
    fail($sformatf("esums: %s on %0d crossings, flag seen set on %0d", direction, crossings,
                   flags_set));
endfunction

// ----------------------------------------------------------------------------
// Scenario
// ----------------------------------------------------------------------------
function automatic void esums_check_lanes();
  for (int lane = 0; lane < NUM_LANES; lane++) begin
    if (gt.fail_frames[lane] != 0)
      fail($sformatf("lane %0d failed in %0d frames", lane, gt.fail_frames[lane]));
  end
endfunction

// One run per COS and SIN table, each table written in IDLE
task automatic esums_run(bit full_table);
  int first;
  esums_write_table();
  start_run();
  check_lanes_locked();
  first = esums_sent.size();
  esums_drive(full_table);
  wait_crossings(16);
  esums_check_frames(first);
  esums_check_lanes();
  stop_run();
endtask

task automatic test_esums_clamp();
  if (CORE_PHI != 32 || CORE_ETA != 16) begin
    fail("esums_clamp scenario needs the default build");
    return;
  end
  phy.random_skews();
  esums_table_spread();
  start_crossings(64);
  esums_run(0);
  esums_table_full(0);
  esums_run(1);
  esums_table_full(1);
  esums_run(1);
  esums_count(1);
endtask

// The spread table needs 32 columns, so a small build runs the full tables only
task automatic test_esums_clamp_small();
  phy.random_skews();
  start_crossings(64);
  esums_table_full(0);
  esums_run(1);
  esums_table_full(1);
  esums_run(1);
  esums_count(0);
endtask
