// Gairdner-OBE top level

module gob_top
  import gob_pkg::*;
#(
    parameter int unsigned TOPN_LEVELS = TOPN_PUB,
    parameter bit          FAR_LEVELS  = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Events
    input  logic         s_axis_tvalid,
    output logic         s_axis_tready,
    input  logic [255:0] s_axis_tdata,

    // Book updates
    output logic         m_axis_tvalid,
    input  logic         m_axis_tready,
    output logic [511:0] m_axis_tdata,
    output logic         m_axis_tlast,

    // Control
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [  AXIL_AW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [  AXIL_DW-1:0] s_axil_wdata,
    input  logic [AXIL_DW/8-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [  AXIL_AW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [  AXIL_DW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // Interrupt
    output logic irq
);

  gob_evt_if evt_bus ();
  gob_pipe_if pipe ();
  gob_book_if book_bus ();
  gob_bookst_if bookst_bus ();
  gob_bookctl_if bookctl_bus ();
  gob_ord_if ord_bus ();
  gob_level_if level_bus ();
  gob_refill_if refill_bus ();
  gob_view_if view_bus ();
  gob_cfg_if cfg_bus ();
  gob_stat_if stat_bus ();
  gob_eng_if eng_bus ();
  gob_claim_if claim_bus ();
  gob_clear_if clear_bus ();
  gob_win_if win_bus ();
  gob_far_if far_bus ();
  gob_lvleng_if lvleng_bus ();
  gob_rc_if rc_bus ();

  logic ingress_init_done;
  logic ordtab_init_done;
  logic level_init_done;
  logic side_init_done;
  logic conflate_init_done;
  logic csr_init_done;
  logic far_init_done;
  logic init_done;

  // Every RAM walked
  assign init_done = ingress_init_done && ordtab_init_done && level_init_done
                  && side_init_done && conflate_init_done && csr_init_done && far_init_done;

  // Decode, directory, sequence and price
  gob_ingress #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .init_done_all(init_done),
      .evt          (evt_bus.ingress),
      .pipe         (pipe.unit),
      .book         (book_bus.ingress),
      .cfg          (cfg_bus.ingress),
      .init_done    (ingress_init_done)
  );

  // Issue, slot pipeline and forwarding
  gob_hazard #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_hazard (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .evt      (evt_bus.hazard),
      .eng      (eng_bus.hazard),
      .claim    (claim_bus.hazard),
      .clear    (clear_bus.hazard),
      .pipe     (pipe.hazard),
      .book     (book_bus.reader),
      .bookst   (bookst_bus.reader),
      .ord      (ord_bus.reader),
      .level    (level_bus.reader),
      .stat     (stat_bus.hazard)
  );

  // Order table
  gob_ordtab u_ordtab (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .book     (book_bus.reader),
      .bookst   (bookst_bus.ordtab),
      .ord      (ord_bus.ordtab),
      .stat     (stat_bus.ordtab),
      .init_done(ordtab_init_done)
  );

  // Level store
  gob_level #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_level (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .level    (level_bus.level),
      .refill   (refill_bus.level),
      .win      (win_bus.reader),
      .far      (far_bus.level),
      .lvleng   (lvleng_bus.level),
      .init_done(level_init_done)
  );

  // Side stage: bitmaps, windows and top-N cache
  gob_side #(
      .TOPN_LEVELS(TOPN_LEVELS),
      .FAR_LEVELS (FAR_LEVELS)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .pipe     (pipe.unit),
      .book     (book_bus.reader),
      .level    (level_bus.reader),
      .refill   (refill_bus.topn),
      .bookst   (bookst_bus.reader),
      .view     (view_bus.topn),
      .win      (win_bus.side),
      .rc       (rc_bus.side),
      .stat     (stat_bus.side),
      .init_done(side_init_done)
  );

  // Conflation and output
  gob_conflate u_conflate (
      .clk          (clk),
      .rst_n        (rst_n),
      .book         (book_bus.reader),
      .view         (view_bus.conflate),
      .stat         (stat_bus.conflate),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .init_done    (conflate_init_done)
  );

  // Far store and recentering
  if (FAR_LEVELS) begin : g_far
    gob_fareng_if far_rc0_bus ();
    gob_fareng_if far_rc1_bus ();
    gob_fareng_if far_pull_bus ();

    gob_far u_far (
        .clk      (clk),
        .rst_n    (rst_n),
        .pipe     (pipe.unit),
        .far      (far_bus.far),
        .rc0      (far_rc0_bus.far),
        .rc1      (far_rc1_bus.far),
        .pull     (far_pull_bus.far),
        .bookst   (bookst_bus.far),
        .init_done(far_init_done)
    );

    gob_recenter u_recenter (
        .clk     (clk),
        .rst_n   (rst_n),
        .pipe    (pipe.unit),
        .rc      (rc_bus.recenter),
        .eng     (eng_bus.engine),
        .claim   (claim_bus.engine),
        .lvl     (lvleng_bus.engine),
        .far_rc0 (far_rc0_bus.engine),
        .far_rc1 (far_rc1_bus.engine),
        .far_pull(far_pull_bus.engine),
        .far_mon (far_bus.monitor),
        .bookst  (bookst_bus.recenter),
        .stat    (stat_bus.recenter)
    );
  end else begin : g_no_far
    assign far_init_done = 1'b1;
    assign bookst_bus.clear_hold = '0;
  end

  // Book states, epochs and rebuilds
  gob_snap #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_snap (
      .clk    (clk),
      .rst_n  (rst_n),
      .pipe   (pipe.unit),
      .book   (book_bus.reader),
      .bookst (bookst_bus.snap),
      .bookctl(bookctl_bus.snap),
      .clear  (clear_bus.snap),
      .eng    (eng_bus.engine)
  );

  // Registers, counters and exceptions
  gob_csr #(
      .FAR_LEVELS(FAR_LEVELS)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done_all (init_done),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .irq           (irq),
      .pipe          (pipe.unit),
      .cfg           (cfg_bus.csr),
      .bookctl       (bookctl_bus.csr),
      .stat          (stat_bus.csr),
      .book          (book_bus.reader),
      .view          (view_bus.reader),
      .bookst        (bookst_bus.csr),
      .init_done     (csr_init_done)
  );

endmodule
