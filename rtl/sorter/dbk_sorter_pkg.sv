// ============================================================================
// dbk_sorter_pkg.sv : sorting network shapes and sorter latency
// ============================================================================

package dbk_sorter_pkg;

  // --------------------------------------------------------------------------
  // Limits and pipelining
  // --------------------------------------------------------------------------
  localparam int MAX_WIRES = 64;
  localparam int MAX_LEVELS = 21;
  localparam int LEVELS_PER_STAGE = 2;

  typedef logic [MAX_WIRES-1:0] wire_mask_t;
  typedef logic [MAX_LEVELS:0][MAX_WIRES-1:0] level_masks_t;
  typedef logic [MAX_LEVELS-1:0] level_set_t;

  typedef enum logic {
    NET_SORT  = 1'b0,
    NET_MERGE = 1'b1
  } net_kind_e;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  function automatic int pow2_ceil(input int n);
    return 1 << $clog2(n);
  endfunction

  function automatic int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  function automatic int max_int(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int width_of(input int n);
    return (n > 1) ? $clog2(n) : 1;
  endfunction

  // Length of the sorted lists after t levels of the merge tree
  function automatic int list_length(input int keep, input int num_out, input int t);
    int length;
    length = keep;
    for (int u = 0; u < t; u++) length = min_int(2 * length, num_out);
    return length;
  endfunction

  function automatic int merge_wires(input int length);
    return 2 * pow2_ceil(length);
  endfunction

  function automatic wire_mask_t first_wires(input int count);
    wire_mask_t mask;
    mask = '0;
    for (int x = 0; x < count; x++) mask[x] = 1'b1;
    return mask;
  endfunction

  // List A on the low half of the wires, list B on the high half
  function automatic wire_mask_t merge_real(input int length_in, input int length_out);
    return first_wires(length_in) | (first_wires(length_in) << pow2_ceil(length_out));
  endfunction

  // --------------------------------------------------------------------------
  // Network shape
  // --------------------------------------------------------------------------
  // Sort: Batcher odd-even merge sort, descending. Merge: the larger of A[i]
  // and B[P-1-i] on level 0, which leaves a bitonic list of P, then the
  // half-cleaners of a bitonic merge.
  function automatic int net_levels(input net_kind_e kind, input int wires);
    int lg;
    lg = $clog2(wires);
    return (kind == NET_SORT) ? (lg * (lg + 1)) / 2 : lg;
  endfunction

  // Partner of wire x on one level, or -1. The lower-numbered wire of a pair
  // takes the larger key.
  function automatic int partner(input net_kind_e kind, input int wires, input int level,
                                 input int x);
    int count;
    int base;
    int span;
    if (kind == NET_MERGE) begin
      span = wires / 2;
      if (level == 0) return wires - 1 - x;
      if (x >= span) return -1;
      return x ^ (span >> level);
    end
    count = 0;
    for (int p = 1; p < wires; p = 2 * p) begin
      for (int k = p; k >= 1; k = k / 2) begin
        if (count == level) begin
          base = k % p;
          if (x >= base && ((x - base) % (2 * k)) < k && x + k < wires &&
              (x / (2 * p)) == ((x + k) / (2 * p))) begin
            return x + k;
          end
          if (x - k >= base && ((x - k - base) % (2 * k)) < k &&
              ((x - k) / (2 * p)) == (x / (2 * p))) begin
            return x - k;
          end
          return -1;
        end
        count++;
      end
    end
    return -1;
  endfunction

  // Wires that hold a constant empty entry at the input of each level. An
  // empty entry loses every compare, so it always leaves on the lower wire.
  function automatic level_masks_t pad_masks(input net_kind_e kind, input int wires,
                                             input wire_mask_t real_in);
    level_masks_t masks;
    int partner_wire;
    masks = '0;
    masks[0] = ~real_in;
    for (int l = 0; l < net_levels(kind, wires); l++) begin
      masks[l+1] = masks[l];
      for (int x = 0; x < wires; x++) begin
        partner_wire = partner(kind, wires, l, x);
        if (partner_wire > x) begin
          masks[l+1][x] = masks[l][x] & masks[l][partner_wire];
        end else if (partner_wire >= 0) begin
          masks[l+1][x] = masks[l][x] | masks[l][partner_wire];
        end
      end
    end
    return masks;
  endfunction

  // Wires at the input of each level whose value can still reach a kept output
  function automatic level_masks_t live_masks(input net_kind_e kind, input int wires,
                                              input int keep);
    level_masks_t masks;
    int levels;
    int partner_wire;
    levels = net_levels(kind, wires);
    masks = '0;
    masks[levels] = first_wires(keep);
    for (int l = levels - 1; l >= 0; l--) begin
      masks[l] = masks[l+1];
      for (int x = 0; x < wires; x++) begin
        partner_wire = partner(kind, wires, l, x);
        if (partner_wire >= 0) masks[l][x] = masks[l+1][x] | masks[l+1][partner_wire];
      end
    end
    return masks;
  endfunction

  // A compare-exchange is built where both inputs are real and an output is live
  function automatic bit has_compare(input net_kind_e kind, input int wires,
                                     input level_masks_t pads, input level_masks_t lives,
                                     input int level, input int x);
    int partner_wire;
    partner_wire = partner(kind, wires, level, x);
    if (partner_wire < 0) return 1'b0;
    if (pads[level][x] || pads[level][partner_wire]) return 1'b0;
    return lives[level+1][x] || lives[level+1][partner_wire];
  endfunction

  // Levels that hold at least one compare-exchange
  function automatic level_set_t active_levels(input net_kind_e kind, input int wires,
                                               input wire_mask_t real_in, input int keep);
    level_masks_t pads;
    level_masks_t lives;
    level_set_t   active;
    pads   = pad_masks(kind, wires, real_in);
    lives  = live_masks(kind, wires, keep);
    active = '0;
    for (int l = 0; l < net_levels(kind, wires); l++) begin
      for (int x = 0; x < wires; x++) begin
        if (has_compare(kind, wires, pads, lives, l, x)) active[l] = 1'b1;
      end
    end
    return active;
  endfunction

  function automatic int net_depth(input net_kind_e kind, input int wires,
                                   input wire_mask_t real_in, input int keep);
    return $countones(active_levels(kind, wires, real_in, keep));
  endfunction

  // Comparators, counting each pair once
  function automatic int net_compares(input net_kind_e kind, input int wires,
                                      input wire_mask_t real_in, input int keep);
    level_masks_t pads;
    level_masks_t lives;
    int count;
    pads  = pad_masks(kind, wires, real_in);
    lives = live_masks(kind, wires, keep);
    count = 0;
    for (int l = 0; l < net_levels(kind, wires); l++) begin
      for (int x = 0; x < wires; x++) begin
        if (partner(kind, wires, l, x) > x && has_compare(kind, wires, pads, lives, l, x)) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Sorter shape
  // --------------------------------------------------------------------------
  function automatic int tree_depth(input int num_batches);
    return $clog2(num_batches);
  endfunction

  function automatic int batch_depth(input int batch, input int num_out);
    return net_depth(NET_SORT, pow2_ceil(batch), first_wires(batch), min_int(batch, num_out));
  endfunction

  function automatic int merge_depth(input int batch, input int num_out, input int t);
    int keep;
    keep = min_int(batch, num_out);
    return net_depth(
        NET_MERGE,
        merge_wires(
            list_length(keep, num_out, t)
        ),
        merge_real(
            list_length(keep, num_out, t - 1), list_length(keep, num_out, t)
        ),
        list_length(
            keep, num_out, t)
    );
  endfunction

  // Compare levels in front of tree level t (t = 0 is the batch network)
  function automatic int levels_before(input int batch, input int num_out, input int t);
    int levels;
    levels = (t > 0) ? batch_depth(batch, num_out) : 0;
    for (int u = 1; u < t; u++) levels += merge_depth(batch, num_out, u);
    return levels;
  endfunction

  function automatic int sorter_levels(input int batch, input int num_batches, input int num_out);
    return levels_before(batch, num_out, tree_depth(num_batches) + 1);
  endfunction

  function automatic int sorter_compares(input int batch, input int num_batches, input int num_out);
    int keep;
    int count;
    int nodes;
    keep  = min_int(batch, num_out);
    count = net_compares(NET_SORT, pow2_ceil(batch), first_wires(batch), keep);
    nodes = num_batches;
    for (int t = 1; t <= tree_depth(num_batches); t++) begin
      nodes = (nodes + 1) / 2;
      count += nodes * net_compares(
          NET_MERGE,
          merge_wires(
              list_length(keep, num_out, t)
          ),
          merge_real(
              list_length(keep, num_out, t - 1), list_length(keep, num_out, t)
          ),
          list_length(
              keep, num_out, t)
      );
    end
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Pipeline registers
  // --------------------------------------------------------------------------
  // A register follows every LEVELS_PER_STAGE compare levels, counted along
  // the path of the last batch. The register after the last level is the
  // output register.
  function automatic bit stage_after(input int level, input int total);
    return ((level + 1) % LEVELS_PER_STAGE == 0) && (level < total - 1);
  endfunction

  function automatic int stages_between(input int first, input int count, input int total);
    int stages;
    stages = 0;
    for (int g = first; g < first + count; g++) stages += int'(stage_after(g, total));
    return stages;
  endfunction

  // Cycles from the last batch at the input to out_valid_o
  function automatic int sorter_latency(input int batch, input int num_batches, input int num_out);
    return stages_between(0, sorter_levels(batch, num_batches, num_out),
                          sorter_levels(batch, num_batches, num_out)) + 1;
  endfunction

endpackage
