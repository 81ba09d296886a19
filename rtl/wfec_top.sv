module wfec_top
  import wfec_pkg::*;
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

    output logic o_irq
);

  // descriptor and completion clients
  logic desc_req_valid, desc_req_ready, desc_beat_valid;
  dma_req_t desc_req;
  dma_rd_beat_t desc_beat;
  logic cpl_req_valid, cpl_req_ready, cpl_beat_valid, cpl_beat_ready;
  logic cpl_done, cpl_err, cpl_flush;
  logic [1:0] cpl_resp;
  dma_req_t cpl_req;
  logic [AXI_DW-1:0] cpl_beat;

  // load and harq read clients
  logic load_req_valid, load_req_ready, load_raw, load_beat_valid, load_beat_ready;
  logic load_done, load_err, load_flush;
  logic [1:0] load_resp;
  dma_req_t load_req;
  dma_rd_beat_t load_beat;
  logic hrd_req_valid, hrd_req_ready, hrd_beat_valid, hrd_beat_ready;
  logic hrd_done, hrd_err, hrd_flush;
  logic [1:0] hrd_resp;
  logic rd_stop, load_err_now, hrd_err_now;
  logic [1:0] rd_err_resp;
  dma_req_t hrd_req;
  dma_rd_beat_t hrd_beat;

  // output and harq write clients
  logic out_req_valid, out_req_ready, out_beat_valid, out_beat_ready;
  logic out_done, out_err, out_flush, out_parity;
  logic [1:0] out_resp;
  dma_req_t out_req;
  logic [AXI_DW-1:0] out_beat;
  logic iter_out_req_valid, iter_out_beat_valid, iter_out_flush;
  dma_req_t iter_out_req;
  logic [AXI_DW-1:0] iter_out_beat;
  logic rdm_out_req_valid, rdm_out_beat_valid, rdm_out_flush;
  dma_req_t rdm_out_req;
  logic [AXI_DW-1:0] rdm_out_beat;
  logic hwr_req_valid, hwr_req_ready, hwr_beat_valid, hwr_beat_ready;
  logic hwr_done, hwr_err, hwr_flush, hwr_parity, hwr_burst;
  logic [1:0] hwr_resp;
  dma_req_t hwr_req;
  logic [AXI_DW-1:0] hwr_beat;

  // interleaver check and address stream
  logic chk_start, chk_done, chk_ok;
  logic [K_W-1:0] chk_kn, chk_p0;
  logic [3:0][K_W-1:0] chk_q;
  logic [3:0] chk_detail;
  logic gen_start, gen_interleaved, gen_valid, gen_last, gen_ready;
  logic [M_W-1:0] gen_m;
  logic [K_W-1:0] gen_kn, gen_p0;
  logic [3:0][K_W-1:0] gen_q;
  step_tag_t gen_tag;
  logic iter_gen_start, iter_gen_interleaved, iter_gen_ready;
  logic [M_W-1:0] iter_gen_m;
  logic [K_W-1:0] iter_gen_kn, iter_gen_p0;
  logic [3:0][K_W-1:0] iter_gen_q;
  logic enc_gen_start, enc_gen_interleaved, enc_gen_ready;
  logic [M_W-1:0] enc_gen_m;
  logic [K_W-1:0] enc_gen_kn, enc_gen_p0;
  logic [3:0][K_W-1:0] enc_gen_q;
  llr_port_req_t iter_exec_req, enc_exec_req, vit_exec_req;
  logic vit_out_req_valid, vit_out_beat_valid, vit_out_flush;
  dma_req_t vit_out_req;
  logic [AXI_DW-1:0] vit_out_beat;

  // steps
  logic load_start, load_stage_flush, load_stage_done;
  stage_result_t load_result;
  job_t load_job;
  logic port_half;
  logic [EXEC_UNITS-1:0] exec_start, exec_done;
  stage_result_t [EXEC_UNITS-1:0] exec_result;
  logic [EXEC_UNITS-1:0][3:0] exec_parity;
  job_t exec_job;
  logic exec_half, exec_flush;
  logic [WB_UNITS-1:0] wb_start, wb_done;
  stage_result_t [WB_UNITS-1:0] wb_result;
  logic [WB_UNITS-1:0][3:0] wb_parity;
  job_t wb_job;
  logic wb_flush;

  // llr buffer ports
  llr_load_req_t port_req;
  logic port_cancel;
  llr_port_req_t exec_req;
  llr_port_rsp_t port_rsp, exec_rsp;

  // map processors
  logic hi_start, hi_dec, hi_first, hi_done, siso_flush;
  logic [M_W-1:0] hi_m;
  logic step_valid, siso_out_valid, siso_parity_err;
  siso_in_t step;
  step_tag_t step_tag, siso_out_tag;
  siso_out_t  siso_out;

  // parity injection
  ram_group_e inject_group;
  logic inject_buf, inject_siso, inject_iter, inject_vit, inject_dma, inject_taken;

  wfec_ctrl u_ctrl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_irq            (o_irq),
      .o_desc_req_valid (desc_req_valid),
      .o_desc_req       (desc_req),
      .i_desc_req_ready (desc_req_ready),
      .i_desc_beat_valid(desc_beat_valid),
      .i_desc_beat      (desc_beat),
      .o_cpl_req_valid  (cpl_req_valid),
      .o_cpl_req        (cpl_req),
      .i_cpl_req_ready  (cpl_req_ready),
      .o_cpl_beat_valid (cpl_beat_valid),
      .o_cpl_beat       (cpl_beat),
      .i_cpl_beat_ready (cpl_beat_ready),
      .i_cpl_done       (cpl_done),
      .i_cpl_err        (cpl_err),
      .i_cpl_resp       (cpl_resp),
      .o_cpl_flush      (cpl_flush),
      .o_chk_start      (chk_start),
      .o_chk_kn         (chk_kn),
      .o_chk_p0         (chk_p0),
      .o_chk_q          (chk_q),
      .i_chk_done       (chk_done),
      .i_chk_ok         (chk_ok),
      .i_chk_detail     (chk_detail),
      .o_load_start     (load_start),
      .o_load_job       (load_job),
      .o_port_half      (port_half),
      .o_load_flush     (load_stage_flush),
      .i_load_done      (load_stage_done),
      .i_load_result    (load_result),
      .o_exec_start     (exec_start),
      .o_exec_job       (exec_job),
      .o_exec_half      (exec_half),
      .o_exec_flush     (exec_flush),
      .i_exec_done      (exec_done),
      .i_exec_result    (exec_result),
      .i_exec_parity    (exec_parity),
      .o_wb_start       (wb_start),
      .o_wb_job         (wb_job),
      .o_wb_flush       (wb_flush),
      .i_wb_done        (wb_done),
      .i_wb_result      (wb_result),
      .i_wb_parity      (wb_parity),
      .i_load_err_now   (load_err_now),
      .i_hrd_err_now    (hrd_err_now),
      .i_rd_err_resp    (rd_err_resp),
      .o_rd_stop        (rd_stop),
      .i_out_err        (out_err),
      .i_out_resp       (out_resp),
      .i_out_parity     (out_parity),
      .i_hwr_err        (hwr_err),
      .i_hwr_resp       (hwr_resp),
      .i_hwr_parity     (hwr_parity),
      .o_inject_group   (inject_group),
      .i_inject_taken   (inject_taken)
  );

  wfec_dma u_dma (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_arid           (o_arid),
      .o_araddr         (o_araddr),
      .o_arlen          (o_arlen),
      .o_arsize         (o_arsize),
      .o_arburst        (o_arburst),
      .o_arlock         (o_arlock),
      .o_arcache        (o_arcache),
      .o_arprot         (o_arprot),
      .o_arvalid        (o_arvalid),
      .i_arready        (i_arready),
      .i_rid            (i_rid),
      .i_rdata          (i_rdata),
      .i_rresp          (i_rresp),
      .i_rlast          (i_rlast),
      .i_rvalid         (i_rvalid),
      .o_rready         (o_rready),
      .o_awid           (o_awid),
      .o_awaddr         (o_awaddr),
      .o_awlen          (o_awlen),
      .o_awsize         (o_awsize),
      .o_awburst        (o_awburst),
      .o_awlock         (o_awlock),
      .o_awcache        (o_awcache),
      .o_awprot         (o_awprot),
      .o_awvalid        (o_awvalid),
      .i_awready        (i_awready),
      .o_wdata          (o_wdata),
      .o_wstrb          (o_wstrb),
      .o_wlast          (o_wlast),
      .o_wvalid         (o_wvalid),
      .i_wready         (i_wready),
      .i_bid            (i_bid),
      .i_bresp          (i_bresp),
      .i_bvalid         (i_bvalid),
      .o_bready         (o_bready),
      .i_desc_req_valid (desc_req_valid),
      .i_desc_req       (desc_req),
      .o_desc_req_ready (desc_req_ready),
      .o_desc_beat_valid(desc_beat_valid),
      .o_desc_beat      (desc_beat),
      .i_load_req_valid (load_req_valid),
      .i_load_req       (load_req),
      .i_load_raw       (load_raw),
      .o_load_req_ready (load_req_ready),
      .o_load_beat_valid(load_beat_valid),
      .o_load_beat      (load_beat),
      .i_load_beat_ready(load_beat_ready),
      .o_load_done      (load_done),
      .o_load_err       (load_err),
      .o_load_resp      (load_resp),
      .i_load_flush     (load_flush),
      .i_hrd_req_valid  (hrd_req_valid),
      .i_hrd_req        (hrd_req),
      .o_hrd_req_ready  (hrd_req_ready),
      .o_hrd_beat_valid (hrd_beat_valid),
      .o_hrd_beat       (hrd_beat),
      .i_hrd_beat_ready (hrd_beat_ready),
      .o_hrd_done       (hrd_done),
      .o_hrd_err        (hrd_err),
      .o_hrd_resp       (hrd_resp),
      .i_hrd_flush      (hrd_flush),
      .i_rd_stop        (rd_stop),
      .o_load_err_now   (load_err_now),
      .o_hrd_err_now    (hrd_err_now),
      .o_rd_err_resp    (rd_err_resp),
      .i_cpl_req_valid  (cpl_req_valid),
      .i_cpl_req        (cpl_req),
      .o_cpl_req_ready  (cpl_req_ready),
      .i_cpl_beat_valid (cpl_beat_valid),
      .i_cpl_beat       (cpl_beat),
      .o_cpl_beat_ready (cpl_beat_ready),
      .o_cpl_done       (cpl_done),
      .o_cpl_err        (cpl_err),
      .o_cpl_resp       (cpl_resp),
      .i_cpl_flush      (cpl_flush),
      .i_out_req_valid  (out_req_valid),
      .i_out_req        (out_req),
      .o_out_req_ready  (out_req_ready),
      .i_out_beat_valid (out_beat_valid),
      .i_out_beat       (out_beat),
      .o_out_beat_ready (out_beat_ready),
      .o_out_done       (out_done),
      .o_out_err        (out_err),
      .o_out_resp       (out_resp),
      .o_out_parity     (out_parity),
      .i_out_flush      (out_flush),
      .i_hwr_req_valid  (hwr_req_valid),
      .i_hwr_req        (hwr_req),
      .o_hwr_req_ready  (hwr_req_ready),
      .i_hwr_beat_valid (hwr_beat_valid),
      .i_hwr_beat       (hwr_beat),
      .o_hwr_beat_ready (hwr_beat_ready),
      .o_hwr_done       (hwr_done),
      .o_hwr_err        (hwr_err),
      .o_hwr_resp       (hwr_resp),
      .o_hwr_parity     (hwr_parity),
      .o_hwr_burst      (hwr_burst),
      .i_hwr_flush      (hwr_flush),
      .i_inject_group   (inject_group),
      .o_inject_taken   (inject_dma)
  );

  wfec_out_merge u_out_merge (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_iter_req_valid (iter_out_req_valid),
      .i_iter_req       (iter_out_req),
      .i_iter_beat_valid(iter_out_beat_valid),
      .i_iter_beat      (iter_out_beat),
      .i_iter_flush     (iter_out_flush),
      .i_vit_req_valid  (vit_out_req_valid),
      .i_vit_req        (vit_out_req),
      .i_vit_beat_valid (vit_out_beat_valid),
      .i_vit_beat       (vit_out_beat),
      .i_vit_flush      (vit_out_flush),
      .i_rdm_req_valid  (rdm_out_req_valid),
      .i_rdm_req        (rdm_out_req),
      .i_rdm_beat_valid (rdm_out_beat_valid),
      .i_rdm_beat       (rdm_out_beat),
      .i_rdm_flush      (rdm_out_flush),
      .o_req_valid      (out_req_valid),
      .o_req            (out_req),
      .o_beat_valid     (out_beat_valid),
      .o_beat           (out_beat),
      .o_flush          (out_flush)
  );

  wfec_inject_merge u_inject_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_buf  (inject_buf),
      .i_siso (inject_siso),
      .i_iter (inject_iter),
      .i_vit  (inject_vit),
      .i_dma  (inject_dma),
      .o_taken(inject_taken)
  );

  wfec_ratedm u_ratedm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (load_start),
      .i_job            (load_job),
      .i_flush          (load_stage_flush),
      .o_done           (load_stage_done),
      .o_result         (load_result),
      .i_wb_start       (wb_start[WB_RATEDM]),
      .i_wb_job         (wb_job),
      .i_wb_flush       (wb_flush),
      .o_wb_done        (wb_done[WB_RATEDM]),
      .o_wb_result      (wb_result[WB_RATEDM]),
      .o_load_req_valid (load_req_valid),
      .o_load_req       (load_req),
      .o_load_raw       (load_raw),
      .i_load_req_ready (load_req_ready),
      .i_load_beat_valid(load_beat_valid),
      .i_load_beat      (load_beat),
      .o_load_beat_ready(load_beat_ready),
      .i_load_done      (load_done),
      .i_load_err       (load_err),
      .i_load_resp      (load_resp),
      .o_load_flush     (load_flush),
      .o_hrd_req_valid  (hrd_req_valid),
      .o_hrd_req        (hrd_req),
      .i_hrd_req_ready  (hrd_req_ready),
      .i_hrd_beat_valid (hrd_beat_valid),
      .i_hrd_beat       (hrd_beat),
      .o_hrd_beat_ready (hrd_beat_ready),
      .i_hrd_done       (hrd_done),
      .i_hrd_err        (hrd_err),
      .i_hrd_resp       (hrd_resp),
      .o_hrd_flush      (hrd_flush),
      .o_out_req_valid  (rdm_out_req_valid),
      .o_out_req        (rdm_out_req),
      .i_out_req_ready  (out_req_ready),
      .o_out_beat_valid (rdm_out_beat_valid),
      .o_out_beat       (rdm_out_beat),
      .i_out_beat_ready (out_beat_ready),
      .i_out_done       (out_done),
      .i_out_err        (out_err),
      .i_out_resp       (out_resp),
      .i_out_parity     (out_parity),
      .o_out_flush      (rdm_out_flush),
      .o_hwr_req_valid  (hwr_req_valid),
      .o_hwr_req        (hwr_req),
      .i_hwr_req_ready  (hwr_req_ready),
      .o_hwr_beat_valid (hwr_beat_valid),
      .o_hwr_beat       (hwr_beat),
      .i_hwr_beat_ready (hwr_beat_ready),
      .i_hwr_done       (hwr_done),
      .i_hwr_err        (hwr_err),
      .i_hwr_resp       (hwr_resp),
      .i_hwr_parity     (hwr_parity),
      .i_hwr_burst      (hwr_burst),
      .o_hwr_flush      (hwr_flush),
      .o_buf_req        (port_req),
      .o_buf_cancel     (port_cancel),
      .i_buf_rsp        (port_rsp)
  );

  wfec_llr_buf u_llr_buf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_half   (port_half),
      .i_exec_half   (exec_half),
      .i_port_req    (port_req),
      .i_port_cancel (port_cancel),
      .o_port_rsp    (port_rsp),
      .i_exec_req    (exec_req),
      .o_exec_rsp    (exec_rsp),
      .i_inject_group(inject_group),
      .o_inject_taken(inject_buf)
  );

  wfec_arp u_arp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_chk_start      (chk_start),
      .i_chk_kn         (chk_kn),
      .i_chk_p0         (chk_p0),
      .i_chk_q          (chk_q),
      .o_chk_done       (chk_done),
      .o_chk_ok         (chk_ok),
      .o_chk_detail     (chk_detail),
      .i_gen_start      (gen_start),
      .i_gen_interleaved(gen_interleaved),
      .i_gen_m          (gen_m),
      .i_gen_kn         (gen_kn),
      .i_gen_p0         (gen_p0),
      .i_gen_q          (gen_q),
      .o_gen_valid      (gen_valid),
      .o_gen_tag        (gen_tag),
      .o_gen_last       (gen_last),
      .i_gen_ready      (gen_ready)
  );

  wfec_siso u_siso (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hi_start    (hi_start),
      .i_hi_dec      (hi_dec),
      .i_hi_first    (hi_first),
      .i_hi_m        (hi_m),
      .i_flush       (siso_flush),
      .o_hi_done     (hi_done),
      .i_step_valid  (step_valid),
      .i_step        (step),
      .i_step_tag    (step_tag),
      .o_out_valid   (siso_out_valid),
      .o_out         (siso_out),
      .o_out_tag     (siso_out_tag),
      .o_parity_err  (siso_parity_err),
      .i_inject_group(inject_group),
      .o_inject_taken(inject_siso)
  );

  // The Viterbi write-back reads no RAM of its own, and the rate de-matcher's parity errors
  // are taken from its result while it runs.
  assign wb_parity[WB_VIT] = '0;
  assign wb_parity[WB_RATEDM] = '0;

  wfec_iter u_iter (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_load_start     (load_start),
      .i_start          (exec_start[EXEC_ITER]),
      .i_job            (exec_job),
      .i_flush          (exec_flush),
      .o_done           (exec_done[EXEC_ITER]),
      .o_result         (exec_result[EXEC_ITER]),
      .o_parity_group   (exec_parity[EXEC_ITER]),
      .i_wb_start       (wb_start[WB_ITER]),
      .i_wb_job         (wb_job),
      .i_wb_flush       (wb_flush),
      .o_wb_done        (wb_done[WB_ITER]),
      .o_wb_result      (wb_result[WB_ITER]),
      .o_wb_parity_group(wb_parity[WB_ITER]),
      .o_buf_req        (iter_exec_req),
      .i_buf_rsp        (exec_rsp),
      .o_gen_start      (iter_gen_start),
      .o_gen_interleaved(iter_gen_interleaved),
      .o_gen_m          (iter_gen_m),
      .o_gen_kn         (iter_gen_kn),
      .o_gen_p0         (iter_gen_p0),
      .o_gen_q          (iter_gen_q),
      .i_gen_valid      (gen_valid),
      .i_gen_tag        (gen_tag),
      .i_gen_last       (gen_last),
      .o_gen_ready      (iter_gen_ready),
      .o_hi_start       (hi_start),
      .o_hi_dec         (hi_dec),
      .o_hi_first       (hi_first),
      .o_hi_m           (hi_m),
      .o_siso_flush     (siso_flush),
      .i_hi_done        (hi_done),
      .o_step_valid     (step_valid),
      .o_step           (step),
      .o_step_tag       (step_tag),
      .i_out_valid      (siso_out_valid),
      .i_out            (siso_out),
      .i_out_tag        (siso_out_tag),
      .i_siso_parity_err(siso_parity_err),
      .o_out_req_valid  (iter_out_req_valid),
      .o_out_req        (iter_out_req),
      .i_out_req_ready  (out_req_ready),
      .o_out_beat_valid (iter_out_beat_valid),
      .o_out_beat       (iter_out_beat),
      .i_out_beat_ready (out_beat_ready),
      .i_out_done       (out_done),
      .i_out_err        (out_err),
      .i_out_resp       (out_resp),
      .i_out_parity     (out_parity),
      .o_out_flush      (iter_out_flush),
      .i_inject_group   (inject_group),
      .o_inject_taken   (inject_iter)
  );

  wfec_enc u_enc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (exec_start[EXEC_ENC]),
      .i_job            (exec_job),
      .i_flush          (exec_flush),
      .o_done           (exec_done[EXEC_ENC]),
      .o_result         (exec_result[EXEC_ENC]),
      .o_parity_group   (exec_parity[EXEC_ENC]),
      .o_buf_req        (enc_exec_req),
      .i_buf_rsp        (exec_rsp),
      .o_gen_start      (enc_gen_start),
      .o_gen_interleaved(enc_gen_interleaved),
      .o_gen_m          (enc_gen_m),
      .o_gen_kn         (enc_gen_kn),
      .o_gen_p0         (enc_gen_p0),
      .o_gen_q          (enc_gen_q),
      .i_gen_valid      (gen_valid),
      .i_gen_tag        (gen_tag),
      .i_gen_last       (gen_last),
      .o_gen_ready      (enc_gen_ready)
  );

  wfec_exec_merge u_exec_merge (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_iter_req(iter_exec_req),
      .i_vit_req (vit_exec_req),
      .i_enc_req (enc_exec_req),
      .o_req     (exec_req)
  );

  wfec_gen_sel u_gen_sel (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_iter_start      (iter_gen_start),
      .i_iter_interleaved(iter_gen_interleaved),
      .i_iter_m          (iter_gen_m),
      .i_iter_kn         (iter_gen_kn),
      .i_iter_p0         (iter_gen_p0),
      .i_iter_q          (iter_gen_q),
      .i_iter_ready      (iter_gen_ready),
      .i_enc_start       (enc_gen_start),
      .i_enc_interleaved (enc_gen_interleaved),
      .i_enc_m           (enc_gen_m),
      .i_enc_kn          (enc_gen_kn),
      .i_enc_p0          (enc_gen_p0),
      .i_enc_q           (enc_gen_q),
      .i_enc_ready       (enc_gen_ready),
      .o_start           (gen_start),
      .o_interleaved     (gen_interleaved),
      .o_m               (gen_m),
      .o_kn              (gen_kn),
      .o_p0              (gen_p0),
      .o_q               (gen_q),
      .o_ready           (gen_ready)
  );

  wfec_vit u_vit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (exec_start[EXEC_VIT]),
      .i_job           (exec_job),
      .i_flush         (exec_flush),
      .o_done          (exec_done[EXEC_VIT]),
      .o_result        (exec_result[EXEC_VIT]),
      .o_parity_group  (exec_parity[EXEC_VIT]),
      .i_wb_start      (wb_start[WB_VIT]),
      .i_wb_job        (wb_job),
      .i_wb_flush      (wb_flush),
      .o_wb_done       (wb_done[WB_VIT]),
      .o_wb_result     (wb_result[WB_VIT]),
      .o_buf_req       (vit_exec_req),
      .i_buf_rsp       (exec_rsp),
      .o_out_req_valid (vit_out_req_valid),
      .o_out_req       (vit_out_req),
      .i_out_req_ready (out_req_ready),
      .o_out_beat_valid(vit_out_beat_valid),
      .o_out_beat      (vit_out_beat),
      .i_out_beat_ready(out_beat_ready),
      .i_out_done      (out_done),
      .i_out_err       (out_err),
      .i_out_resp      (out_resp),
      .i_out_parity    (out_parity),
      .o_out_flush     (vit_out_flush),
      .i_inject_group  (inject_group),
      .o_inject_taken  (inject_vit)
  );

  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

endmodule
