module wfec_dmd_car
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_trk_valid,
    input  dmd_sym_t                i_trk_sym,
    output logic     [CHANNELS-1:0] o_car_space,

    output logic      o_car_valid,
    output dmd_dsym_t o_car_sym,
    input  logic      i_demap_space,

    input dmd_burst_t [CHANNELS-1:0] i_active,
    input logic [CHANNELS-1:0] i_stop,
    input logic [UW_SLOTS*UW_MAX*2-1:0] i_uw_table,

    input  logic i_inject_arm,
    output logic o_inject_taken
);

  localparam int unsigned STORE_WORDS = CHANNELS * SSTORE_DEPTH;
  localparam int unsigned STORE_W = 2 * SYM_W + 1;

  logic store_we;
  logic [CH_W+SSTORE_AW-1:0] store_waddr;
  logic [STORE_W-1:0] store_wdata;
  logic store_inject;
  logic store_re;
  logic [CH_W+SSTORE_AW-1:0] store_raddr;
  logic [STORE_W-1:0] store_rdata;
  logic store_rerr;

  logic [CHANNELS-1:0] written;
  logic [CHANNELS-1:0] release_sym;
  logic [CHANNELS-1:0] done;
  logic [CHANNELS-1:0] pending;
  logic point_valid;
  car_point_t point;
  logic point_pop;
  car_par_t [CHANNELS-1:0] par;
  logic [CHANNELS-1:0] epoch;
  logic state_valid;
  logic [CH_W-1:0] state_ch;
  car_state_t state;
  logic [CHANNELS-1:0] state_ready;

  wfec_dmd_car_in u_in (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_trk_valid   (i_trk_valid),
      .i_trk_sym     (i_trk_sym),
      .o_car_space   (o_car_space),
      .i_active      (i_active),
      .i_stop        (i_stop),
      .i_uw_table    (i_uw_table),
      .o_store_we    (store_we),
      .o_store_waddr (store_waddr),
      .o_store_wdata (store_wdata),
      .o_store_inject(store_inject),
      .i_inject_arm  (i_inject_arm),
      .o_inject_taken(o_inject_taken),
      .o_written     (written),
      .i_release     (release_sym),
      .i_done        (done),
      .i_pending     (pending),
      .o_point_valid (point_valid),
      .o_point       (point),
      .i_point_pop   (point_pop),
      .o_par         (par),
      .o_epoch       (epoch)
  );

  wfec_ram_2p #(
      .DEPTH (STORE_WORDS),
      .UNITS (1),
      .UNIT_W(STORE_W)
  ) u_store (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_we    (store_we),
      .i_waddr (store_waddr),
      .i_wmask (1'b1),
      .i_wdata (store_wdata),
      .i_inject(store_inject),
      .i_re    (store_re),
      .i_raddr (store_raddr),
      .o_rdata (store_rdata),
      .o_rerr  (store_rerr)
  );

  wfec_dmd_car_fit u_fit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_point_valid(point_valid),
      .i_point      (point),
      .o_point_pop  (point_pop),
      .i_par        (par),
      .i_epoch      (epoch),
      .i_stop       (i_stop),
      .o_state_valid(state_valid),
      .o_state_ch   (state_ch),
      .o_state      (state),
      .i_state_ready(state_ready)
  );

  wfec_dmd_car_out u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_state_valid(state_valid),
      .i_state_ch   (state_ch),
      .i_state      (state),
      .o_state_ready(state_ready),
      .i_par        (par),
      .i_stop       (i_stop),
      .i_epoch      (epoch),
      .i_written    (written),
      .o_release    (release_sym),
      .o_done       (done),
      .o_pending    (pending),
      .o_store_re   (store_re),
      .o_store_raddr(store_raddr),
      .i_store_rdata(store_rdata),
      .i_store_rerr (store_rerr),
      .o_car_valid  (o_car_valid),
      .o_car_sym    (o_car_sym),
      .i_demap_space(i_demap_space)
  );

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_car_valid |-> i_demap_space);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_we |-> !$isunknown(store_waddr));
`endif

endmodule
