// ============================================================================
// dbk_cov_pkg.sv : halo geometry shared by the cover modules
// ============================================================================

package dbk_cov_pkg;

  import dbk_pkg::*;

  localparam int TOP = HALO - 1;
  localparam int BOTTOM = ETA - HALO;
  localparam int LEFT = HALO - 1;
  localparam int RIGHT = PHI - HALO;

  typedef enum int {
    SIDE_ABOVE,
    SIDE_BELOW,
    SIDE_LEFT,
    SIDE_RIGHT
  } side_e;

  // Halo position next to core position (eta, phi) on one side
  function automatic void halo_of(input side_e side, input int index, output int eta,
                                  output int phi, output int core_eta, output int core_phi);
    case (side)
      SIDE_ABOVE: begin
        eta      = TOP;
        phi      = HALO + index;
        core_eta = HALO;
        core_phi = phi;
      end
      SIDE_BELOW: begin
        eta      = BOTTOM;
        phi      = HALO + index;
        core_eta = BOTTOM - 1;
        core_phi = phi;
      end
      SIDE_LEFT: begin
        eta      = HALO + index;
        phi      = LEFT;
        core_eta = eta;
        core_phi = HALO;
      end
      default: begin
        eta      = HALO + index;
        phi      = RIGHT;
        core_eta = eta;
        core_phi = RIGHT - 1;
      end
    endcase
  endfunction

  function automatic int side_length(input side_e side);
    return (side == SIDE_ABOVE || side == SIDE_BELOW) ? CORE_PHI : CORE_ETA;
  endfunction

endpackage
