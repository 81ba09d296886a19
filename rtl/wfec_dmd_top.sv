module wfec_dmd_top
  import wfec_dmd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input  logic              i_psel,
    input  logic              i_penable,
    input  logic              i_pwrite,
    input  logic [APB_AW-1:0] i_paddr,
    input  logic [APB_DW-1:0] i_pwdata,
    input  logic [       3:0] i_pstrb,
    input  logic [       2:0] i_pprot,
    output logic [APB_DW-1:0] o_prdata,
    output logic              o_pready,
    output logic              o_pslverr,

    // axi read
    output logic [AXI_IDW-1:0] o_arid,
    output logic [ AXI_AW-1:0] o_araddr,
    output logic [        7:0] o_arlen,
    output logic [        2:0] o_arsize,
    output logic [        1:0] o_arburst,
    output logic               o_arlock,
    output logic [        3:0] o_arcache,
    output logic [        2:0] o_arprot,
    output logic               o_arvalid,
    input  logic               i_arready,
    input  logic [AXI_IDW-1:0] i_rid,
    input  logic [ AXI_DW-1:0] i_rdata,
    input  logic [        1:0] i_rresp,
    input  logic               i_rlast,
    input  logic               i_rvalid,
    output logic               o_rready,

    // axi write
    output logic [AXI_IDW-1:0] o_awid,
    output logic [ AXI_AW-1:0] o_awaddr,
    output logic [        7:0] o_awlen,
    output logic [        2:0] o_awsize,
    output logic [        1:0] o_awburst,
    output logic               o_awlock,
    output logic [        3:0] o_awcache,
    output logic [        2:0] o_awprot,
    output logic               o_awvalid,
    input  logic               i_awready,
    output logic [ AXI_DW-1:0] o_wdata,
    output logic [ AXI_SW-1:0] o_wstrb,
    output logic               o_wlast,
    output logic               o_wvalid,
    input  logic               i_wready,
    input  logic [AXI_IDW-1:0] i_bid,
    input  logic [        1:0] i_bresp,
    input  logic               i_bvalid,
    output logic               o_bready,

    // samples
    input logic                    i_smp_valid,
    input logic signed [SMP_W-1:0] i_smp_i,
    input logic signed [SMP_W-1:0] i_smp_q,

    output logic o_irq
);

  localparam int unsigned MF_GROUP = 32'(GRP_MF);
  localparam int unsigned SBUF_GROUP_SEL = 32'(GRP_SBUF);
  localparam int unsigned SSTORE_GROUP = 32'(GRP_SSTORE);
  localparam int unsigned OUT_GROUP = 32'(GRP_OUT);
  localparam int unsigned DMA_RD_GROUP = 32'(GRP_DMA_RD);

  // sample path
  logic [CHANNELS-1:0] ch_enable;
  logic [CHANNELS-1:0][R_W-1:0] ch_r;
  logic [CHANNELS-1:0][GAIN_W-1:0] ch_gain;
  logic [CHANNELS-1:0][NCO_W-1:0] ch_nco;
  logic [CHANNELS-1:0][CSET_W-1:0] ch_cset;
  logic [COEF_SETS-1:0][MF_COEFS-1:0][COEF_W-1:0] coef;
  logic [CHANNELS-1:0][LOAD_W-1:0] ch_load;
  logic [UW_SLOTS-1:0][2*UW_MAX-1:0] uw;
  logic [THRESHOLD_W-1:0] threshold;
  logic [APB_DW-1:0] loop_gain;
  logic [TB_W-1:0] time_base;
  logic ddc_valid;
  dmd_smp_t ddc_smp;
  logic mf_valid;
  dmd_mf_smp_t mf_smp;

  // sample buffer
  logic [CHANNELS-1:0][SIDX_W-1:0] wr_idx;
  logic [CHANNELS-1:0] hold_valid;
  logic [CHANNELS-1:0][SIDX_W-1:0] hold_idx;
  logic [CHANNELS-1:0] overrun;
  logic acq_rd_valid;
  dmd_sbuf_rd_t acq_rd;
  logic acq_rd_ready;
  logic acq_rdata_valid;
  dmd_sbuf_word_t acq_rdata;
  logic trk_rd_valid;
  dmd_sbuf_rd_t trk_rd;
  logic trk_rd_ready;
  logic trk_rdata_valid;
  dmd_sbuf_word_t trk_rdata;

  // burst flow
  logic [CHANNELS-1:0] arm;
  dmd_burst_t burst;
  logic [CHANNELS-1:0] active_valid;
  dmd_burst_t [CHANNELS-1:0] active;
  logic [CHANNELS-1:0][GAIN_W-1:0] llr_gain;
  logic [CHANNELS-1:0] armed;
  logic [CHANNELS-1:0] late;
  logic [CHANNELS-1:0] acq_req;
  dmd_burst_t [CHANNELS-1:0] acq_burst;
  logic [CHANNELS-1:0] acq_taken;
  logic acq_done;
  logic [CH_W-1:0] acq_ch;
  dmd_acq_result_t acq_result;
  logic trk_valid;
  dmd_sym_t trk_sym;
  logic [CHANNELS-1:0] car_space;
  logic [CHANNELS-1:0][15:0] trk_rate;
  logic car_valid;
  dmd_dsym_t car_sym;
  logic demap_space;
  logic [CHANNELS-1:0] stop;

  // llr writes
  logic dmap_req_valid;
  dmd_wr_req_t dmap_req;
  logic dmap_req_ready;
  logic dmap_beat_valid;
  dmd_wr_beat_t dmap_beat;
  logic dmap_beat_ready;
  logic llr_offer;
  logic [CH_W-1:0] llr_offer_ch;
  logic llr_take;
  logic [CH_W-1:0] llr_take_ch;
  logic llr_take_last;
  logic wr_resp_valid;
  dmd_wr_resp_t wr_resp;
  logic wr_resp_parity;

  // controller and dma
  logic desc_rd_valid;
  logic [AXI_AW-1:0] desc_rd_addr;
  logic desc_rd_ready;
  logic desc_beat_valid;
  logic [AXI_DW-1:0] desc_beat_data;
  logic desc_beat_err;
  logic desc_beat_parity;
  logic [1:0] desc_beat_resp;
  logic desc_beat_last;
  logic rpt_wr_valid;
  logic [AXI_AW-1:0] rpt_wr_addr;
  logic [RPT_BYTES/AXI_SW-1:0][AXI_DW-1:0] rpt_wr_data;
  logic rpt_wr_ready;
  logic rpt_resp_valid;
  logic rpt_resp_err;
  logic dma_idle;

  // parity injection
  logic [GROUPS-1:0] inject_arm;
  logic [GROUPS-1:0] inject_taken;

  wfec_dmd_ctrl u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .i_smp_valid       (i_smp_valid),
      .o_irq             (o_irq),
      .o_ch_enable       (ch_enable),
      .o_ch_r            (ch_r),
      .o_ch_gain         (ch_gain),
      .o_ch_nco          (ch_nco),
      .o_ch_cset         (ch_cset),
      .o_coef            (coef),
      .i_ch_load         (ch_load),
      .o_uw              (uw),
      .o_threshold       (threshold),
      .o_loop_gain       (loop_gain),
      .o_time            (time_base),
      .o_arm             (arm),
      .o_burst           (burst),
      .o_active_valid    (active_valid),
      .o_active          (active),
      .o_llr_gain        (llr_gain),
      .o_stop            (stop),
      .i_armed           (armed),
      .i_late            (late),
      .i_overrun         (overrun),
      .i_acq_done        (acq_done),
      .i_acq_ch          (acq_ch),
      .i_acq_result      (acq_result),
      .i_trk_rate        (trk_rate),
      .o_inject_arm      (inject_arm),
      .i_inject_taken    (inject_taken),
      .o_desc_rd_valid   (desc_rd_valid),
      .o_desc_rd_addr    (desc_rd_addr),
      .i_desc_rd_ready   (desc_rd_ready),
      .i_desc_beat_valid (desc_beat_valid),
      .i_desc_beat_data  (desc_beat_data),
      .i_desc_beat_err   (desc_beat_err),
      .i_desc_beat_parity(desc_beat_parity),
      .i_desc_beat_resp  (desc_beat_resp),
      .i_desc_beat_last  (desc_beat_last),
      .o_rpt_wr_valid    (rpt_wr_valid),
      .o_rpt_wr_addr     (rpt_wr_addr),
      .o_rpt_wr_data     (rpt_wr_data),
      .i_rpt_wr_ready    (rpt_wr_ready),
      .i_rpt_resp_valid  (rpt_resp_valid),
      .i_rpt_resp_err    (rpt_resp_err),
      .i_llr_offer       (llr_offer),
      .i_llr_offer_ch    (llr_offer_ch),
      .i_llr_take        (llr_take),
      .i_llr_take_ch     (llr_take_ch),
      .i_llr_take_last   (llr_take_last),
      .i_wr_resp_valid   (wr_resp_valid),
      .i_wr_resp         (wr_resp),
      .i_wr_resp_parity  (wr_resp_parity),
      .i_dma_idle        (dma_idle)
  );

  wfec_dmd_ddc u_ddc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_smp_valid(i_smp_valid),
      .i_smp_i    (i_smp_i),
      .i_smp_q    (i_smp_q),
      .i_ch_enable(ch_enable),
      .i_ch_r     (ch_r),
      .i_ch_gain  (ch_gain),
      .i_ch_nco   (ch_nco),
      .o_ch_load  (ch_load),
      .o_ddc_valid(ddc_valid),
      .o_ddc_smp  (ddc_smp)
  );

  wfec_dmd_mf u_mf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ch_enable   (ch_enable),
      .i_ch_cset     (ch_cset),
      .i_coef        (coef),
      .i_ddc_valid   (ddc_valid),
      .i_ddc_smp     (ddc_smp),
      .o_mf_valid    (mf_valid),
      .o_mf_smp      (mf_smp),
      .i_inject_arm  (inject_arm[MF_GROUP]),
      .o_inject_taken(inject_taken[MF_GROUP])
  );

  wfec_dmd_sbuf u_sbuf (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ch_enable      (ch_enable),
      .i_mf_valid       (mf_valid),
      .i_mf_smp         (mf_smp),
      .o_wr_idx         (wr_idx),
      .i_hold_valid     (hold_valid),
      .i_hold_idx       (hold_idx),
      .o_overrun        (overrun),
      .i_acq_rd_valid   (acq_rd_valid),
      .i_acq_rd         (acq_rd),
      .o_acq_rd_ready   (acq_rd_ready),
      .o_acq_rdata_valid(acq_rdata_valid),
      .o_acq_rdata      (acq_rdata),
      .i_trk_rd_valid   (trk_rd_valid),
      .i_trk_rd         (trk_rd),
      .o_trk_rd_ready   (trk_rd_ready),
      .o_trk_rdata_valid(trk_rdata_valid),
      .o_trk_rdata      (trk_rdata),
      .i_inject_arm     (inject_arm[SBUF_GROUP_SEL]),
      .o_inject_taken   (inject_taken[SBUF_GROUP_SEL])
  );

  wfec_dmd_acq u_acq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_acq_req        (acq_req),
      .i_acq_burst      (acq_burst),
      .o_acq_taken      (acq_taken),
      .i_stop           (stop),
      .o_acq_done       (acq_done),
      .o_acq_ch         (acq_ch),
      .o_acq_result     (acq_result),
      .o_acq_rd_valid   (acq_rd_valid),
      .o_acq_rd         (acq_rd),
      .i_acq_rd_ready   (acq_rd_ready),
      .i_acq_rdata_valid(acq_rdata_valid),
      .i_acq_rdata      (acq_rdata),
      .i_uw_table       (uw),
      .i_threshold      (threshold)
  );

  wfec_dmd_trk u_trk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_arm            (arm),
      .i_burst          (burst),
      .o_armed          (armed),
      .o_late           (late),
      .i_stop           (stop),
      .i_loop_gain      (loop_gain),
      .o_acq_req        (acq_req),
      .o_acq_burst      (acq_burst),
      .i_acq_taken      (acq_taken),
      .i_acq_done       (acq_done),
      .i_acq_ch         (acq_ch),
      .i_acq_result     (acq_result),
      .i_wr_idx         (wr_idx),
      .o_hold_valid     (hold_valid),
      .o_hold_idx       (hold_idx),
      .o_trk_rd_valid   (trk_rd_valid),
      .o_trk_rd         (trk_rd),
      .i_trk_rd_ready   (trk_rd_ready),
      .i_trk_rdata_valid(trk_rdata_valid),
      .i_trk_rdata      (trk_rdata),
      .o_trk_valid      (trk_valid),
      .o_trk_sym        (trk_sym),
      .i_car_space      (car_space),
      .o_trk_rate       (trk_rate)
  );

  wfec_dmd_car u_car (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_active      (active),
      .i_stop        (stop),
      .i_uw_table    (uw),
      .i_trk_valid   (trk_valid),
      .i_trk_sym     (trk_sym),
      .o_car_space   (car_space),
      .o_car_valid   (car_valid),
      .o_car_sym     (car_sym),
      .i_demap_space (demap_space),
      .i_inject_arm  (inject_arm[SSTORE_GROUP]),
      .o_inject_taken(inject_taken[SSTORE_GROUP])
  );

  wfec_dmd_demap u_demap (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_active         (active),
      .i_llr_gain       (llr_gain),
      .i_stop           (stop),
      .i_car_valid      (car_valid),
      .i_car_sym        (car_sym),
      .o_demap_space    (demap_space),
      .o_dmap_req_valid (dmap_req_valid),
      .o_dmap_req       (dmap_req),
      .i_dmap_req_ready (dmap_req_ready),
      .o_dmap_beat_valid(dmap_beat_valid),
      .o_dmap_beat      (dmap_beat),
      .i_dmap_beat_ready(dmap_beat_ready),
      .i_inject_arm     (inject_arm[OUT_GROUP]),
      .o_inject_taken   (inject_taken[OUT_GROUP])
  );

  wfec_dmd_dma u_dma (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_arid            (o_arid),
      .o_araddr          (o_araddr),
      .o_arlen           (o_arlen),
      .o_arsize          (o_arsize),
      .o_arburst         (o_arburst),
      .o_arlock          (o_arlock),
      .o_arcache         (o_arcache),
      .o_arprot          (o_arprot),
      .o_arvalid         (o_arvalid),
      .i_arready         (i_arready),
      .i_rid             (i_rid),
      .i_rdata           (i_rdata),
      .i_rresp           (i_rresp),
      .i_rlast           (i_rlast),
      .i_rvalid          (i_rvalid),
      .o_rready          (o_rready),
      .o_awid            (o_awid),
      .o_awaddr          (o_awaddr),
      .o_awlen           (o_awlen),
      .o_awsize          (o_awsize),
      .o_awburst         (o_awburst),
      .o_awlock          (o_awlock),
      .o_awcache         (o_awcache),
      .o_awprot          (o_awprot),
      .o_awvalid         (o_awvalid),
      .i_awready         (i_awready),
      .o_wdata           (o_wdata),
      .o_wstrb           (o_wstrb),
      .o_wlast           (o_wlast),
      .o_wvalid          (o_wvalid),
      .i_wready          (i_wready),
      .i_bid             (i_bid),
      .i_bresp           (i_bresp),
      .i_bvalid          (i_bvalid),
      .o_bready          (o_bready),
      .i_desc_rd_valid   (desc_rd_valid),
      .i_desc_rd_addr    (desc_rd_addr),
      .o_desc_rd_ready   (desc_rd_ready),
      .o_desc_beat_valid (desc_beat_valid),
      .o_desc_beat_data  (desc_beat_data),
      .o_desc_beat_err   (desc_beat_err),
      .o_desc_beat_parity(desc_beat_parity),
      .o_desc_beat_resp  (desc_beat_resp),
      .o_desc_beat_last  (desc_beat_last),
      .i_rpt_wr_valid    (rpt_wr_valid),
      .i_rpt_wr_addr     (rpt_wr_addr),
      .i_rpt_wr_data     (rpt_wr_data),
      .o_rpt_wr_ready    (rpt_wr_ready),
      .o_rpt_resp_valid  (rpt_resp_valid),
      .o_rpt_resp_err    (rpt_resp_err),
      .i_dmap_req_valid  (dmap_req_valid),
      .i_dmap_req        (dmap_req),
      .o_dmap_req_ready  (dmap_req_ready),
      .i_dmap_beat_valid (dmap_beat_valid),
      .i_dmap_beat       (dmap_beat),
      .o_dmap_beat_ready (dmap_beat_ready),
      .o_llr_offer       (llr_offer),
      .o_llr_offer_ch    (llr_offer_ch),
      .o_llr_take        (llr_take),
      .o_llr_take_ch     (llr_take_ch),
      .o_llr_take_last   (llr_take_last),
      .o_wr_resp_valid   (wr_resp_valid),
      .o_wr_resp         (wr_resp),
      .o_wr_resp_parity  (wr_resp_parity),
      .i_inject_arm      (inject_arm[DMA_RD_GROUP]),
      .o_inject_taken    (inject_taken[DMA_RD_GROUP]),
      .o_idle            (dma_idle)
  );

  // the report queue group is served inside the controller
  assign inject_taken[0] = 1'b0;
  assign inject_taken[GROUPS-1] = 1'b0;

  // time base and the channels' active flags are not used by any unit here
  logic [2:0] unused_apb_prot;
  logic [TB_W-1:0] unused_time;
  logic [CHANNELS-1:0] unused_active_valid;
  logic [1:0] unused_inject_arm;
  assign unused_apb_prot = i_pprot;
  assign unused_time = time_base;
  assign unused_active_valid = active_valid;
  assign unused_inject_arm = {inject_arm[GROUPS-1], inject_arm[0]};

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_irq);
  assert property (@(posedge i_clk) !i_rst_n |-> !o_arvalid && !o_awvalid && !o_wvalid);
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rready && !o_bready);
`endif

endmodule
