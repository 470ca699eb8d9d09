// ============================================================================
// dbk_sort_rank_pkg.sv : reference rank order of sorter candidates
// ============================================================================

package dbk_sort_rank_pkg;
  import dbk_pkg::*;

  localparam int RANK_KEY_W = OBJ_ET_W + 1;

  typedef logic [RANK_KEY_W-1:0] rank_key_t;

  function automatic rank_key_t rank_key(input obj_t obj);
    return obj.valid ? {1'b1, obj.et} : '0;
  endfunction

  // Larger key first, lower tile index on a tie
  function automatic logic ranks_ahead(input obj_t first, input int first_index, input obj_t second,
                                       input int second_index);
    return (rank_key(first) > rank_key(second)) ||
        ((rank_key(first) == rank_key(second)) && (first_index < second_index));
  endfunction

endpackage
