// ============================================================================
// jet_model_pkg.sv : behavioural jet and pile-up reference model
// ============================================================================

package jet_model_pkg;

  import dbk_pkg::*;

  typedef logic [ROWS_PER_GROUP-1:0][PU_TERM_W-1:0] pu_group_t;
  typedef jet_cand_t [JET_BATCH-1:0] jet_batch_cands_t;

  // verilog_format: off
  localparam int RHO_SHIFT = 8;
  localparam int PU_SHIFT  = 8;
  localparam int PU_ROUND  = 128;
  localparam real RECIP_ONE = 65536.0;
  // verilog_format: on

  // ==========================================================================
  // Reference model
  // ==========================================================================
  class jet_model;

    tower_array_t     towers;
    int               s3              [        ETA] [PHI];
    bit               seed            [        ETA] [PHI];
    longint           rho             [        ETA];
    longint           pu              [        ETA];
    jet_batch_cands_t cands           [CORE_GROUPS];
    pu_group_t        pu_groups       [CORE_GROUPS];

    // Problems found in the model output and feature counts
    int               errors;
    int               seeds;
    int               sat_jets;
    int               clamped_jets;
    int               zero_jets;
    int               rows_one_below;
    int               rows_none_below;
    int               rows_full_sum;

    function new();
      errors          = 0;
      seeds           = 0;
      sat_jets        = 0;
      clamped_jets    = 0;
      zero_jets       = 0;
      rows_one_below  = 0;
      rows_none_below = 0;
      rows_full_sum   = 0;
    endfunction

    // ------------------------------------------------------------------------
    // Towers, positions outside the array read as zero
    // ------------------------------------------------------------------------
    function int total_at(input int eta, input int phi);
      if (eta < 0 || eta >= ETA || phi < 0 || phi >= PHI) return 0;
      return int'(towers[eta][phi].em) + int'(towers[eta][phi].had);
    endfunction

    function bit sat_at(input int eta, input int phi);
      if (eta < 0 || eta >= ETA || phi < 0 || phi >= PHI) return 1'b0;
      return towers[eta][phi].em == ET_SAT || towers[eta][phi].had == ET_SAT;
    endfunction

    function int s3_at(input int eta, input int phi);
      int sum;
      if (eta < 0 || eta >= ETA || phi < 0 || phi >= PHI) return 0;
      sum = 0;
      for (int de = -1; de <= 1; de++) begin
        for (int dp = -1; dp <= 1; dp++) begin
          sum += total_at(eta + de, phi + dp);
        end
      end
      return sum;
    endfunction

    // Larger value wins, equal values go to the smaller raster index
    function bit beats(input int value_a, input int index_a, input int value_b, input int index_b);
      return value_a > value_b || (value_a == value_b && index_a < index_b);
    endfunction

    function longint recip(input int count);
      if (count == 0) return 0;
      return longint'($floor(RECIP_ONE / real'(count) + 0.5));
    endfunction

    function bit in_core(input int eta, input int phi);
      return eta >= HALO && eta < HALO + CORE_ETA && phi >= HALO && phi < HALO + CORE_PHI;
    endfunction

    // ------------------------------------------------------------------------
    // One crossing
    // ------------------------------------------------------------------------
    function void run(input tower_array_t array, input int jet_threshold, input int pu_threshold);
      towers = array;

      for (int e = 0; e < ETA; e++) begin
        for (int p = 0; p < PHI; p++) begin
          s3[e][p] = s3_at(e, p);
        end
      end

      // Seeds beat every other position of their window
      for (int e = 0; e < ETA; e++) begin
        for (int p = 0; p < PHI; p++) begin
          bit is_seed;
          is_seed = in_core(e, p) && s3[e][p] >= jet_threshold && s3[e][p] > 0;
          for (int de = -JET_HALF; de <= JET_HALF && is_seed; de++) begin
            for (int dp = -JET_HALF; dp <= JET_HALF && is_seed; dp++) begin
              if (de != 0 || dp != 0) begin
                is_seed =
                    beats(s3[e][p], e * PHI + p, s3_at(e + de, p + dp), (e + de) * PHI + (p + dp));
              end
            end
          end
          seed[e][p] = is_seed;
        end
      end

      // Row densities
      for (int e = 0; e < ETA; e++) begin
        longint sum;
        int     count;
        sum   = 0;
        count = 0;
        for (int p = 0; p < PHI; p++) begin
          if (towers[e][p].valid && total_at(e, p) < pu_threshold) begin
            sum += total_at(e, p);
            count++;
          end
        end
        rho[e] = (sum * recip(count)) >>> RHO_SHIFT;
        if (count == 1) rows_one_below++;
        if (count == 0) rows_none_below++;
        if (sum == longint'(PHI) * 2 * ET_SAT) rows_full_sum++;
      end

      // Subtraction terms
      for (int e = 0; e < ETA; e++) begin
        longint sum;
        sum = 0;
        for (int de = -JET_HALF; de <= JET_HALF; de++) begin
          if (e + de >= 0 && e + de < ETA) sum += rho[e+de];
        end
        pu[e] = (longint'(JET_WINDOW) * sum + PU_ROUND) >>> PU_SHIFT;
      end

      for (int b = 0; b < CORE_GROUPS; b++) begin
        for (int i = 0; i < ROWS_PER_GROUP; i++) begin
          pu_groups[b][i] = PU_TERM_W'(pu[HALO+ROWS_PER_GROUP*b+i]);
        end
      end

      // One candidate per tile
      for (int b = 0; b < CORE_GROUPS; b++) begin
        for (int t = 0; t < JET_BATCH; t++) begin
          int found;
          cands[b][t] = '0;
          found = 0;
          for (int i = 0; i < JET_TILE; i++) begin
            for (int x = 0; x < JET_TILE; x++) begin
              int e;
              int p;
              e = HALO + JET_TILE * b + i;
              p = HALO + JET_TILE * t + x;
              if (seed[e][p]) begin
                found++;
                seeds++;
                cands[b][t] = make_candidate(e, p);
              end
            end
          end
          if (found > 1) begin
            $display("ERROR: model placed %0d seeds in tile %0d of tile row %0d", found, t, b);
            errors++;
          end
        end
      end

      errors += spacing_violations();
    endfunction

    function jet_cand_t make_candidate(input int eta, input int phi);
      jet_cand_t cand;
      longint    jet_sum;
      longint    energy;
      bit        sat;
      jet_sum = 0;
      sat     = 1'b0;
      for (int de = -JET_HALF; de <= JET_HALF; de++) begin
        for (int dp = -JET_HALF; dp <= JET_HALF; dp++) begin
          jet_sum += total_at(eta + de, phi + dp);
          sat |= sat_at(eta + de, phi + dp);
        end
      end
      energy = jet_sum - pu[eta];
      if (energy < 0) begin
        energy = 0;
        zero_jets++;
      end
      cand           = '0;
      cand.et_sub    = JET_SUM_W'(energy);
      cand.obj.valid = 1'b1;
      cand.obj.eta   = OBJ_ETA_W'(eta - HALO);
      cand.obj.phi   = OBJ_PHI_W'(phi - HALO);
      if (sat) begin
        cand.obj.et  = OBJ_ET_MAX;
        cand.obj.sat = 1'b1;
        sat_jets++;
      end else if (energy > longint'(OBJ_ET_MAX)) begin
        cand.obj.et  = OBJ_ET_MAX;
        cand.obj.sat = 1'b1;
        clamped_jets++;
      end else begin
        cand.obj.et = OBJ_ET_W'(energy);
      end
      return cand;
    endfunction

    // Jets of one crossing never share a W x W window
    function int spacing_violations();
      int count;
      count = 0;
      for (int a = 0; a < NUM_JET_TILES; a++) begin
        for (int b = a + 1; b < NUM_JET_TILES; b++) begin
          obj_t first_jet;
          obj_t second_jet;
          first_jet  = cands[a/JET_BATCH][a%JET_BATCH].obj;
          second_jet = cands[b/JET_BATCH][b%JET_BATCH].obj;
          if (first_jet.valid && second_jet.valid
              && (int'(first_jet.eta) - int'(second_jet.eta)) inside {[-JET_HALF:JET_HALF]}
              && (int'(first_jet.phi) - int'(second_jet.phi)) inside {[-JET_HALF:JET_HALF]}) begin
            $display("ERROR: jets at (%0d,%0d) and (%0d,%0d) share a window", first_jet.eta,
                     first_jet.phi, second_jet.eta, second_jet.phi);
            count++;
          end
        end
      end
      return count;
    endfunction

    function int seed_count();
      int count;
      count = 0;
      for (int e = 0; e < ETA; e++) begin
        for (int p = 0; p < PHI; p++) begin
          count += int'(seed[e][p]);
        end
      end
      return count;
    endfunction

  endclass

  // ==========================================================================
  // Tower arrays
  // ==========================================================================
  class tower_source;

    static function tower_t make_tower(input int em, input int had);
      tower_t tower;
      tower.valid = 1'b1;
      tower.em    = ET_W'(em);
      tower.had   = ET_W'(had);
      return tower;
    endfunction

    static function tower_array_t uniform(input int em, input int had);
      tower_array_t towers;
      for (int e = 0; e < ETA; e++) begin
        for (int p = 0; p < PHI; p++) begin
          towers[e][p] = make_tower(em, had);
        end
      end
      return towers;
    endfunction

    // Occupied towers get energies up to max_et, the rest small noise, and a
    // few towers are invalid with both layers zero as after a lane failure.
    static function tower_array_t random(input int occupancy, input int max_et, input int noise,
                                         input int invalid);
      tower_array_t towers;
      for (int e = 0; e < ETA; e++) begin
        for (int p = 0; p < PHI; p++) begin
          if ($urandom_range(99) < invalid) begin
            towers[e][p] = '0;
          end else if ($urandom_range(99) < occupancy) begin
            towers[e][p] = make_tower($urandom_range(max_et), $urandom_range(max_et));
          end else begin
            towers[e][p] = make_tower($urandom_range(noise), $urandom_range(noise));
          end
        end
      end
      return towers;
    endfunction

    // Few distinct values, so equal 3x3 sums are common
    static function tower_array_t coarse(input int occupancy);
      tower_array_t towers;
      towers = uniform(0, 0);
      for (int e = 0; e < ETA; e++) begin
        for (int p = 0; p < PHI; p++) begin
          if ($urandom_range(99) < occupancy) towers[e][p] = make_tower(8 * $urandom_range(2), 0);
        end
      end
      return towers;
    endfunction

    static function tower_array_t plateau(input int eta, input int phi, input int rows,
                                          input int cols, input int em);
      tower_array_t towers;
      towers = uniform(0, 0);
      for (int e = eta; e < eta + rows; e++) begin
        for (int p = phi; p < phi + cols; p++) begin
          if (e >= 0 && e < ETA && p >= 0 && p < PHI) towers[e][p] = make_tower(em, 0);
        end
      end
      return towers;
    endfunction

  endclass

endpackage
