// ============================================================================
// tb_tower_cal_small.sv : calibration testbench at the smallest build
// ============================================================================

module tb_tower_cal_small;

  tb_tower_cal u_tb ();

endmodule
