// ============================================================================
// bqt_top.sv
// Bequia-TM egress traffic manager top level
// ============================================================================

module bqt_top
  import bqt_pkg::*;
#(
    parameter bqt_cfg_t CFG = BQT_CFG_FULL
) (
    // Core clock domain
    input  logic                                 clk,
    input  logic                                 rst_n,

    // Ingress stream
    input  logic                                 s_axis_tvalid,
    output logic                                 s_axis_tready,
    input  logic [DATA_W-1:0]                    s_axis_tdata,
    input  logic [KEEP_W-1:0]                    s_axis_tkeep,
    input  logic                                 s_axis_tlast,
    input  logic [TUSER_IN_W-1:0]                s_axis_tuser,

    // Egress stream
    output logic                                 m_axis_tvalid,
    input  logic                                 m_axis_tready,
    output logic [DATA_W-1:0]                    m_axis_tdata,
    output logic [KEEP_W-1:0]                    m_axis_tkeep,
    output logic                                 m_axis_tlast,
    output logic [PORT_W-1:0]                    m_axis_tdest,
    output logic [TUSER_OUT_W-1:0]               m_axis_tuser,

    // Port flow control
    input  logic [CFG.ports-1:0]                 credit_return,
    input  logic [CFG.ports-1:0][NUM_PRIOS-1:0]  pfc_pause,
    output logic [CFG.ports-1:0][NUM_PRIOS-1:0]  pfc_xoff,

    // APB clock domain
    input  logic                                 pclk,
    input  logic                                 presetn,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic [CSR_ADDR_W-1:0]                paddr,
    input  logic [CSR_DATA_W-1:0]                pwdata,
    input  logic [3:0]                           pstrb,
    input  logic [2:0]                           pprot,
    output logic                                 pready,
    output logic [CSR_DATA_W-1:0]                prdata,
    output logic                                 pslverr
);

  // ==========================================================================
  // Resets and inputs
  // ==========================================================================

  logic core_rst_n;
  logic apb_rst_n;

  bqt_reset_sync u_core_reset (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  bqt_reset_sync u_apb_reset (
      .clk      (pclk),
      .rst_n_in (presetn),
      .rst_n_out(apb_rst_n)
  );

  // Pause levels are sampled once so every unit sees the same value
  logic [CFG.ports-1:0][NUM_PRIOS-1:0] pause_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      pause_q <= '0;
    end else begin
      pause_q <= pfc_pause;
    end
  end

  // ==========================================================================
  // Inter-unit signals
  // ==========================================================================

  logic                                adm_init_done;
  logic                                calloc_init_done;
  logic                                qm_init_done;
  logic                                sched_init_done;
  logic                                shp_init_done;
  logic                                deq_init_done;
  logic                                regs_init_done;
  logic                                core_ready;

  logic                                alloc_req;
  bqt_alloc_rsp_t                      alloc_rsp;
  bqt_read_bank_t                      read_bank;
  bqt_free_t                           free_cell;
  logic [COUNT_W-1:0]                  free_cells;
  bqt_cell_wr_t                        cell_wr;
  bqt_cell_rd_req_t                    cell_rd_req;
  bqt_cell_rd_rsp_t                    cell_rd_rsp;
  bqt_link_wr_t                        link_wr;
  bqt_link_rd_req_t                    link_rd_req;
  bqt_link_rd_rsp_t                    link_rd_rsp;

  bqt_enq_req_t                        enq_req;
  logic                                enq_ready;
  bqt_enq_note_t                       enq_note;
  logic [cfg_queues(CFG)-1:0]          nonempty;
  bqt_head_req_t                       head_req;
  bqt_head_rsp_t                       head_rsp;
  bqt_pop_req_t                        pop_req;
  bqt_desc_t                           desc;
  bqt_xdesc_t                          xdesc;
  bqt_xfree_t                          xfree;
  bqt_desc_pop_t                       desc_pop;
  bqt_release_t                        release_frame;

  bqt_charge_t                         charge;
  bqt_xcharge_t                        xcharge;
  logic [CFG.ports-1:0]                port_cir_ok;
  logic [CFG.ports-1:0]                port_pir_ok;
  logic [CFG.sites-1:0]                site_cir_ok;
  logic [CFG.sites-1:0]                site_pir_ok;
  logic [CFG.services-1:0]             service_cir_ok;
  logic [CFG.services-1:0]             service_pir_ok;
  logic [CFG.ports-1:0]                xcap_ok;
  logic [CFG.ports-1:0]                port_enable;

  bqt_in_stat_t                        in_stat;
  bqt_out_stat_t                       out_stat;
  bqt_csr_req_t                        adm_csr_req;
  bqt_csr_rsp_t                        adm_csr_rsp;
  bqt_csr_req_t                        sched_csr_req;
  bqt_csr_rsp_t                        sched_csr_rsp;
  bqt_csr_req_t                        shp_csr_req;
  bqt_csr_rsp_t                        shp_csr_rsp;
  bqt_csr_req_t                        deq_csr_req;
  bqt_csr_rsp_t                        deq_csr_rsp;

  // Every unit has finished its post-reset sweep
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      core_ready <= 1'b0;
    end else begin
      core_ready <= adm_init_done & calloc_init_done & qm_init_done & sched_init_done &
                    shp_init_done & deq_init_done & regs_init_done;
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================

  bqt_adm #(
      .CFG        (CFG),
      .alloc_rsp_t(bqt_alloc_rsp_t),
      .cell_wr_t  (bqt_cell_wr_t),
      .link_wr_t  (bqt_link_wr_t),
      .enq_req_t  (bqt_enq_req_t),
      .xdesc_t    (bqt_xdesc_t),
      .xfree_t    (bqt_xfree_t),
      .release_t  (bqt_release_t),
      .in_stat_t  (bqt_in_stat_t),
      .csr_req_t  (bqt_csr_req_t),
      .csr_rsp_t  (bqt_csr_rsp_t)
  ) u_adm (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .core_ready   (core_ready),
      .init_done    (adm_init_done),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .alloc_req    (alloc_req),
      .alloc_rsp    (alloc_rsp),
      .cell_wr      (cell_wr),
      .link_wr      (link_wr),
      .enq_req      (enq_req),
      .enq_ready    (enq_ready),
      .xdesc        (xdesc),
      .xfree        (xfree),
      .release_in   (release_frame),
      .port_enable  (port_enable),
      .pfc_xoff     (pfc_xoff),
      .in_stat      (in_stat),
      .csr_req      (adm_csr_req),
      .csr_rsp      (adm_csr_rsp)
  );

  // ==========================================================================
  // Cell allocator and buffer
  // ==========================================================================

  bqt_calloc #(
      .CFG        (CFG),
      .alloc_rsp_t(bqt_alloc_rsp_t),
      .read_bank_t(bqt_read_bank_t),
      .free_t     (bqt_free_t)
  ) u_calloc (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .init_done (calloc_init_done),
      .alloc_req (alloc_req),
      .alloc_rsp (alloc_rsp),
      .read_bank (read_bank),
      .free_in   (free_cell),
      .free_cells(free_cells)
  );

  bqt_cbuf #(
      .CFG          (CFG),
      .cell_wr_t    (bqt_cell_wr_t),
      .cell_rd_req_t(bqt_cell_rd_req_t),
      .cell_rd_rsp_t(bqt_cell_rd_rsp_t)
  ) u_cbuf (
      .clk    (clk),
      .rst_n  (core_rst_n),
      .cell_wr(cell_wr),
      .rd_req (cell_rd_req),
      .rd_rsp (cell_rd_rsp)
  );

  // ==========================================================================
  // Queue manager
  // ==========================================================================

  bqt_qm #(
      .CFG          (CFG),
      .link_wr_t    (bqt_link_wr_t),
      .link_rd_req_t(bqt_link_rd_req_t),
      .link_rd_rsp_t(bqt_link_rd_rsp_t),
      .enq_req_t    (bqt_enq_req_t),
      .enq_note_t   (bqt_enq_note_t),
      .head_req_t   (bqt_head_req_t),
      .head_rsp_t   (bqt_head_rsp_t),
      .pop_req_t    (bqt_pop_req_t),
      .desc_t       (bqt_desc_t)
  ) u_qm (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .init_done  (qm_init_done),
      .link_wr    (link_wr),
      .link_rd_req(link_rd_req),
      .link_rd_rsp(link_rd_rsp),
      .enq_req    (enq_req),
      .enq_ready  (enq_ready),
      .enq_note   (enq_note),
      .nonempty   (nonempty),
      .head_req   (head_req),
      .head_rsp   (head_rsp),
      .pop_req    (pop_req),
      .desc       (desc)
  );

  // ==========================================================================
  // Scheduler and shaper
  // ==========================================================================

  bqt_sched #(
      .CFG       (CFG),
      .enq_note_t(bqt_enq_note_t),
      .head_req_t(bqt_head_req_t),
      .head_rsp_t(bqt_head_rsp_t),
      .pop_req_t (bqt_pop_req_t),
      .charge_t  (bqt_charge_t),
      .desc_pop_t(bqt_desc_pop_t),
      .csr_req_t (bqt_csr_req_t),
      .csr_rsp_t (bqt_csr_rsp_t)
  ) u_sched (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .init_done     (sched_init_done),
      .nonempty      (nonempty),
      .enq_note      (enq_note),
      .head_req      (head_req),
      .head_rsp      (head_rsp),
      .pop_req       (pop_req),
      .charge        (charge),
      .port_cir_ok   (port_cir_ok),
      .port_pir_ok   (port_pir_ok),
      .site_cir_ok   (site_cir_ok),
      .site_pir_ok   (site_pir_ok),
      .service_cir_ok(service_cir_ok),
      .service_pir_ok(service_pir_ok),
      .desc_pop      (desc_pop),
      .port_enable   (port_enable),
      .pfc_pause     (pause_q),
      .credit_return (credit_return),
      .csr_req       (sched_csr_req),
      .csr_rsp       (sched_csr_rsp)
  );

  bqt_shp #(
      .CFG      (CFG),
      .charge_t (bqt_charge_t),
      .xcharge_t(bqt_xcharge_t),
      .csr_req_t(bqt_csr_req_t),
      .csr_rsp_t(bqt_csr_rsp_t)
  ) u_shp (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .init_done     (shp_init_done),
      .charge        (charge),
      .xcharge       (xcharge),
      .port_cir_ok   (port_cir_ok),
      .port_pir_ok   (port_pir_ok),
      .site_cir_ok   (site_cir_ok),
      .site_pir_ok   (site_pir_ok),
      .service_cir_ok(service_cir_ok),
      .service_pir_ok(service_pir_ok),
      .xcap_ok       (xcap_ok),
      .csr_req       (shp_csr_req),
      .csr_rsp       (shp_csr_rsp)
  );

  // ==========================================================================
  // Dequeue engine
  // ==========================================================================

  bqt_deq #(
      .CFG          (CFG),
      .desc_t       (bqt_desc_t),
      .xdesc_t      (bqt_xdesc_t),
      .xfree_t      (bqt_xfree_t),
      .desc_pop_t   (bqt_desc_pop_t),
      .read_bank_t  (bqt_read_bank_t),
      .cell_rd_req_t(bqt_cell_rd_req_t),
      .cell_rd_rsp_t(bqt_cell_rd_rsp_t),
      .link_rd_req_t(bqt_link_rd_req_t),
      .link_rd_rsp_t(bqt_link_rd_rsp_t),
      .free_t       (bqt_free_t),
      .release_t    (bqt_release_t),
      .out_stat_t   (bqt_out_stat_t),
      .xcharge_t    (bqt_xcharge_t),
      .csr_req_t    (bqt_csr_req_t),
      .csr_rsp_t    (bqt_csr_rsp_t)
  ) u_deq (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .init_done    (deq_init_done),
      .desc         (desc),
      .xdesc        (xdesc),
      .xfree        (xfree),
      .desc_pop     (desc_pop),
      .read_bank    (read_bank),
      .rd_req       (cell_rd_req),
      .rd_rsp       (cell_rd_rsp),
      .link_rd_req  (link_rd_req),
      .link_rd_rsp  (link_rd_rsp),
      .free_out     (free_cell),
      .release_out  (release_frame),
      .out_stat     (out_stat),
      .xcharge      (xcharge),
      .xcap_ok      (xcap_ok),
      .port_enable  (port_enable),
      .pfc_pause    (pause_q),
      .credit_return(credit_return),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .csr_req      (deq_csr_req),
      .csr_rsp      (deq_csr_rsp)
  );

  // ==========================================================================
  // Registers and statistics
  // ==========================================================================

  bqt_regs #(
      .CFG       (CFG),
      .csr_req_t (bqt_csr_req_t),
      .csr_rsp_t (bqt_csr_rsp_t),
      .in_stat_t (bqt_in_stat_t),
      .out_stat_t(bqt_out_stat_t)
  ) u_regs (
      .pclk         (pclk),
      .presetn      (apb_rst_n),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .clk          (clk),
      .rst_n        (core_rst_n),
      .core_ready   (core_ready),
      .init_done    (regs_init_done),
      .free_cells   (free_cells),
      .adm_csr_req  (adm_csr_req),
      .adm_csr_rsp  (adm_csr_rsp),
      .sched_csr_req(sched_csr_req),
      .sched_csr_rsp(sched_csr_rsp),
      .shp_csr_req  (shp_csr_req),
      .shp_csr_rsp  (shp_csr_rsp),
      .deq_csr_req  (deq_csr_req),
      .deq_csr_rsp  (deq_csr_rsp),
      .in_stat      (in_stat),
      .out_stat     (out_stat)
  );

endmodule
