module wfec_gls_iter_probe
  import wfec_pkg::*;
();

  localparam int unsigned HD_BUFS = 3;

  logic        [1:0] held_r;
  logic              o_done;
  logic              o_hi_start;
  iter_state_e       state_r;
  logic        [3:0] err_group_r;

  assign held_r      = '0;
  assign o_done      = 1'b0;
  assign o_hi_start  = 1'b0;
  assign state_r     = IT_IDLE;
  assign err_group_r = '0;

  for (genvar b = 0; b < HD_BUFS; b++) begin : g_hd
    wfec_gls_ram_probe u_hd_ram ();
  end

endmodule
