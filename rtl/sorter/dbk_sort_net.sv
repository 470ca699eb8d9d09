// ============================================================================
// dbk_sort_net.sv : pruned, pipelined compare-exchange network
// ============================================================================

module dbk_sort_net
  import dbk_pkg::*;
  import dbk_sorter_pkg::*;
#(
    parameter net_kind_e  KIND    = NET_SORT,
    parameter int         WIRES   = 8,
    parameter wire_mask_t REAL    = '1,
    parameter int         KEEP    = 8,
    parameter int         FIRST   = 0,
    parameter int         TOTAL   = 6,
    parameter int         INDEX_W = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          valid_i,
    // Inputs on pad wires are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input obj_t [WIRES-1:0]              in_obj_i,
    input logic [WIRES-1:0][INDEX_W-1:0] in_index_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                         valid_o,
    output obj_t [KEEP-1:0]              out_obj_o,
    output logic [KEEP-1:0][INDEX_W-1:0] out_index_o
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Shape
  // --------------------------------------------------------------------------
  localparam int LEVELS = net_levels(KIND, WIRES);
  localparam level_masks_t PADS = pad_masks(KIND, WIRES, REAL);
  localparam level_masks_t LIVES = live_masks(KIND, WIRES, KEEP);
  localparam level_set_t ACTIVE = active_levels(KIND, WIRES, REAL, KEEP);
  localparam int DEPTH = $countones(ACTIVE);
  localparam int INTERNAL = (DEPTH > 1) ? stages_between(FIRST, DEPTH - 1, TOTAL) : 0;
  localparam int KEY_W = 1 + OBJ_ET_W + INDEX_W;

  typedef logic [KEY_W-1:0] key_t;

  // Empty entries are all-zero, so every empty key is equal and below any valid key
  function automatic key_t sort_key(input logic valid, input logic [OBJ_ET_W-1:0] et,
                                    input logic [INDEX_W-1:0] index);
    return {valid, et, ~index} & {KEY_W{valid}};
  endfunction

  // ==========================================================================
  // Compare levels
  // ==========================================================================
  // Split per level, so that Verilator sees no loop through one array
  obj_t [WIRES-1:0]              level_obj  [LEVELS+1]  /* verilator split_var */;
  logic [WIRES-1:0][INDEX_W-1:0] level_index[LEVELS+1]  /* verilator split_var */;

  for (genvar x = 0; x < WIRES; x++) begin : g_input
    if (REAL[x]) begin : g_real
      assign level_obj[0][x]   = in_obj_i[x];
      assign level_index[0][x] = in_index_i[x];
    end else begin : g_pad
      assign level_obj[0][x]   = '0;
      assign level_index[0][x] = '0;
    end
  end

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam level_set_t BELOW = level_set_t'((64'(1) << l) - 1);
    localparam int DEPTH_BEFORE = $countones(ACTIVE & BELOW);
    localparam bit STAGE = ACTIVE[l] && (DEPTH_BEFORE < DEPTH - 1) && stage_after(
        FIRST + DEPTH_BEFORE, TOTAL
    );

    obj_t [WIRES-1:0]              next_obj;
    logic [WIRES-1:0][INDEX_W-1:0] next_index;
    // A level left without compares after pruning never reads its swaps
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WIRES-1:0]              swap;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar x = 0; x < WIRES; x++) begin : g_wire
      localparam int Y = partner(KIND, WIRES, l, x);
      localparam bit COMPARE = has_compare(KIND, WIRES, PADS, LIVES, l, x);

      // Swap decision on the upper wire of each built pair
      if (COMPARE && Y > x) begin : g_compare
        assign swap[x] = sort_key(
            level_obj[l][Y].valid, level_obj[l][Y].et, level_index[l][Y]
        ) > sort_key(
            level_obj[l][x].valid, level_obj[l][x].et, level_index[l][x]
        );
      end else begin : g_no_compare
        assign swap[x] = 1'b0;
      end

      if (!LIVES[l+1][x] || PADS[l+1][x]) begin : g_empty
        assign next_obj[x]   = '0;
        assign next_index[x] = '0;
      end else if (COMPARE) begin : g_exchange
        logic exchange;
        assign exchange      = (Y > x) ? swap[x] : swap[Y];
        assign next_obj[x]   = exchange ? level_obj[l][Y] : level_obj[l][x];
        assign next_index[x] = exchange ? level_index[l][Y] : level_index[l][x];
      end else if (Y >= 0 && PADS[l][x]) begin : g_take
        assign next_obj[x]   = level_obj[l][Y];
        assign next_index[x] = level_index[l][Y];
      end else begin : g_pass
        assign next_obj[x]   = level_obj[l][x];
        assign next_index[x] = level_index[l][x];
      end
    end

    if (STAGE) begin : g_stage
      always_ff @(posedge clk_i) begin
        level_obj[l+1]   <= next_obj;
        level_index[l+1] <= next_index;
      end
    end else begin : g_through
      assign level_obj[l+1]   = next_obj;
      assign level_index[l+1] = next_index;
    end
  end

  for (genvar k = 0; k < KEEP; k++) begin : g_output
    assign out_obj_o[k]   = level_obj[LEVELS][k];
    assign out_index_o[k] = level_index[LEVELS][k];
  end

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  if (INTERNAL == 0) begin : g_no_stage
    assign valid_o = valid_i;
  end else begin : g_valid
    logic [INTERNAL-1:0] valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q <= INTERNAL'({valid_q, valid_i});
      end
    end

    assign valid_o = valid_q[INTERNAL-1];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  function automatic bit list_ordered(input obj_t [KEEP-1:0] objs,
                                      input logic [KEEP-1:0][INDEX_W-1:0] indices);
    for (int k = 0; k < KEEP; k++) begin
      if (!objs[k].valid && (objs[k] != '0 || indices[k] != '0)) return 1'b0;
      if (k > 0 && objs[k].valid && sort_key(
              objs[k-1].valid, objs[k-1].et, indices[k-1]
          ) <= sort_key(
              objs[k].valid, objs[k].et, indices[k]
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  `DBK_ASSERT(list_ordered_a, valid_o |-> list_ordered(out_obj_o, out_index_o), clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(valid_known_a, valid_o, clk_i, rst_ni)

endmodule
