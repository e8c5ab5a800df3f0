// ============================================================================
// hk_top.sv  Hokitika-HN home node slice
// ============================================================================

module hk_top
  import hk_pkg::*;
#(
    parameter int IO_ID_W = 8
) (
    input logic   clk,
    input logic   rst_n,
    input slice_t slice_id,

    // ---- Inbound link -------------------------------------------------------
    input  logic               lnk_in_valid,
    input  chan_e              lnk_in_ch,
    input  logic  [ HDR_W-1:0] lnk_in_hdr,
    input  beat_t              lnk_in_data,
    output logic  [NUM_CH-1:0] lnk_in_crd_rtn,

    // ---- Outbound link ------------------------------------------------------
    output logic               lnk_out_valid,
    output chan_e              lnk_out_ch,
    output logic  [ HDR_W-1:0] lnk_out_hdr,
    output beat_t              lnk_out_data,
    input  logic  [NUM_CH-1:0] lnk_out_crd_rtn,

    // ---- Memory master, AXI4 ------------------------------------------------
    output logic                 mem_awvalid,
    input  logic                 mem_awready,
    output logic  [         3:0] mem_awid,
    output addr_t                mem_awaddr,
    output logic  [         7:0] mem_awlen,
    output logic  [         2:0] mem_awsize,
    output logic  [         1:0] mem_awburst,
    output logic                 mem_awlock,
    output logic  [         3:0] mem_awcache,
    output logic  [         2:0] mem_awprot,
    output qos_t                 mem_awqos,
    output logic                 mem_wvalid,
    input  logic                 mem_wready,
    output beat_t                mem_wdata,
    output logic  [DATA_W/8-1:0] mem_wstrb,
    output logic                 mem_wlast,
    output logic                 mem_wuser,
    input  logic                 mem_bvalid,
    output logic                 mem_bready,
    input  logic  [         3:0] mem_bid,
    input  logic  [         1:0] mem_bresp,
    output logic                 mem_arvalid,
    input  logic                 mem_arready,
    output logic  [         4:0] mem_arid,
    output addr_t                mem_araddr,
    output logic  [         7:0] mem_arlen,
    output logic  [         2:0] mem_arsize,
    output logic  [         1:0] mem_arburst,
    output logic                 mem_arlock,
    output logic  [         3:0] mem_arcache,
    output logic  [         2:0] mem_arprot,
    output qos_t                 mem_arqos,
    input  logic                 mem_rvalid,
    output logic                 mem_rready,
    input  logic  [         4:0] mem_rid,
    input  beat_t                mem_rdata,
    input  logic  [         1:0] mem_rresp,
    input  logic                 mem_rlast,
    input  logic                 mem_ruser,

    // ---- I/O slave, AXI4 ----------------------------------------------------
    input  logic                 io_awvalid,
    output logic                 io_awready,
    input  logic  [ IO_ID_W-1:0] io_awid,
    input  addr_t                io_awaddr,
    input  logic  [         7:0] io_awlen,
    input  logic  [         2:0] io_awsize,
    input  logic  [         1:0] io_awburst,
    // Exclusives are served as normal accesses, cache and protection are
    // ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 io_awlock,
    input  logic  [         3:0] io_awcache,
    input  logic  [         2:0] io_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qos_t                 io_awqos,
    input  stash_req_t           io_awuser,
    input  logic                 io_wvalid,
    output logic                 io_wready,
    input  beat_t                io_wdata,
    input  logic  [DATA_W/8-1:0] io_wstrb,
    input  logic                 io_wlast,
    output logic                 io_bvalid,
    input  logic                 io_bready,
    output logic  [ IO_ID_W-1:0] io_bid,
    output logic  [         1:0] io_bresp,
    input  logic                 io_arvalid,
    output logic                 io_arready,
    input  logic  [ IO_ID_W-1:0] io_arid,
    input  addr_t                io_araddr,
    input  logic  [         7:0] io_arlen,
    input  logic  [         2:0] io_arsize,
    input  logic  [         1:0] io_arburst,
    // Exclusives are served as normal accesses, cache and protection are
    // ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 io_arlock,
    input  logic  [         3:0] io_arcache,
    input  logic  [         2:0] io_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qos_t                 io_arqos,
    output logic                 io_rvalid,
    input  logic                 io_rready,
    output logic  [ IO_ID_W-1:0] io_rid,
    output beat_t                io_rdata,
    output logic  [         1:0] io_rresp,
    output logic                 io_rlast,

    // ---- Maintenance, APB ---------------------------------------------------
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,
    output logic        irq
);

  // ---- Unit connections -----------------------------------------------------
  hk_req_if req_bus ();
  hk_evt_if evt_bus ();
  hk_lookup_if lookup_bus ();
  hk_busy_if busy_bus ();
  hk_decide_if decide_bus ();
  hk_commit_if commit_bus ();
  hk_trk_if trk_bus ();
  hk_snpjob_if snpjob_bus ();
  hk_mem_if mem_bus ();
  hk_atom_if atom_bus ();
  hk_msg_if rsp_race_bus ();
  hk_msg_if rsp_retry_bus ();
  hk_msg_if snp_bus ();
  hk_msg_if dat_race_bus ();
  hk_msg_if dat_atom_bus ();
  hk_dbuf_wr_if dbuf_wr_in_bus ();
  hk_dbuf_wr_if dbuf_wr_mem_bus ();
  hk_dbuf_wr_if dbuf_wr_atom_bus ();
  hk_dbuf_rd_if dbuf_rd_out_bus ();
  hk_dbuf_rd_if dbuf_rd_mem_bus ();
  hk_dbuf_rd_if dbuf_rd_atom_bus ();
  hk_io_trk_if io_trk_bus ();
  hk_ioev_if io_race_bus ();
  hk_dbuf_wr_if dbuf_wr_io_bus ();
  hk_dbuf_rd_if dbuf_rd_io_bus ();
  hk_maint_if maint_bus ();
  hk_stash_if stash_bus ();
  hk_qos_if qos_bus ();
  hk_drain_if drain_bus ();
  hk_err_if err_corr_bus ();
  hk_err_if err_fence_bus ();
  hk_err_if err_mem_bus ();
  hk_err_if err_in_bus ();
  hk_err_if err_owner_bus ();
  hk_err_if err_stray_bus ();
  hk_err_if err_credit_bus ();

  logic init_done;
  logic alloc_valid;
  tid_t alloc_tid;

  // ---- Reset ------------------------------------------------------------------
  // One copy per unit, and two for the race unit, whose transaction slots hold
  // most of the block's reset registers.
  localparam int RST_INGRESS = 0;
  localparam int RST_TRACKER = 1;
  localparam int RST_PIPE = 2;
  localparam int RST_RACE = 3;
  localparam int RST_PROGRESS = 4;
  localparam int RST_SNOOP = 5;
  localparam int RST_MEM = 6;
  localparam int RST_DBUF = 7;
  localparam int RST_ATOMIC = 8;
  localparam int RST_EGRESS = 9;
  localparam int RST_IO = 10;
  localparam int RST_MAINT = 11;
  localparam int NUM_RST = 12;

  localparam int PORT_LINK = 0;
  localparam int PORT_MEM = 1;
  localparam int PORT_IO = 2;
  localparam int PORT_APB = 3;
  localparam int NUM_PORTS = 4;

  logic [  NUM_RST-1:0] unit_rst_n;
  logic [NUM_PORTS-1:0] port_on;
  logic                 link_on;
  logic                 mem_on;
  logic                 io_on;
  logic                 apb_on;

  hk_reset #(
      .COPIES(NUM_RST),
      .PORTS (NUM_PORTS)
  ) u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(unit_rst_n),
      .port_on   (port_on)
  );

  assign link_on = port_on[PORT_LINK];
  assign mem_on  = port_on[PORT_MEM];
  assign io_on   = port_on[PORT_IO];
  assign apb_on  = port_on[PORT_APB];

  // ---- Gated port outputs -----------------------------------------------------
  logic [NUM_CH-1:0] core_lnk_in_crd_rtn;
  logic              core_lnk_out_valid;
  logic              core_mem_awvalid;
  logic              core_mem_wvalid;
  logic              core_mem_bready;
  logic              core_mem_arvalid;
  logic              core_mem_rready;
  logic              core_io_awready;
  logic              core_io_wready;
  logic              core_io_bvalid;
  logic              core_io_arready;
  logic              core_io_rvalid;
  logic              core_apb_pready;
  logic              core_apb_pslverr;

  assign lnk_in_crd_rtn = core_lnk_in_crd_rtn & {NUM_CH{link_on}};
  assign lnk_out_valid  = core_lnk_out_valid && link_on;
  assign mem_awvalid    = core_mem_awvalid && mem_on;
  assign mem_wvalid     = core_mem_wvalid && mem_on;
  assign mem_bready     = core_mem_bready && mem_on;
  assign mem_arvalid    = core_mem_arvalid && mem_on;
  assign mem_rready     = core_mem_rready && mem_on;
  assign io_awready     = core_io_awready && io_on;
  assign io_wready      = core_io_wready && io_on;
  assign io_bvalid      = core_io_bvalid && io_on;
  assign io_arready     = core_io_arready && io_on;
  assign io_rvalid      = core_io_rvalid && io_on;
  assign apb_pready     = core_apb_pready && apb_on;
  assign apb_pslverr    = core_apb_pslverr && apb_on;

  // ---- Inbound link ---------------------------------------------------------
  hk_ingress u_ingress (
      .clk       (clk),
      .rst_n     (unit_rst_n[RST_INGRESS]),
      .slice_id  (slice_id),
      .init_done (init_done),
      .in_valid  (lnk_in_valid),
      .in_ch     (lnk_in_ch),
      .in_hdr    (lnk_in_hdr),
      .in_data   (lnk_in_data),
      .in_crd_rtn(core_lnk_in_crd_rtn),
      .req       (req_bus.src),
      .evt       (evt_bus.src),
      .dbuf_wr   (dbuf_wr_in_bus.src),
      .qos       (qos_bus.map_rd),
      .err       (err_in_bus.src)
  );

  // ---- Trackers and Retry -----------------------------------------------------
  hk_tracker u_tracker (
      .clk        (clk),
      .rst_n      (unit_rst_n[RST_TRACKER]),
      .req        (req_bus.dst),
      .lookup     (lookup_bus.trk),
      .busy       (busy_bus.trk),
      .trk        (trk_bus.trk),
      .atom       (atom_bus.trk),
      .io         (io_trk_bus.trk),
      .qos        (qos_bus.trk),
      .rsp_out    (rsp_retry_bus.src),
      .err        (err_credit_bus.src),
      .alloc_valid(alloc_valid),
      .alloc_tid  (alloc_tid)
  );

  // ---- Directory pipeline -----------------------------------------------------
  hk_dir_pipe u_dir_pipe (
      .clk      (clk),
      .rst_n    (unit_rst_n[RST_PIPE]),
      .lookup   (lookup_bus.pipe),
      .busy     (busy_bus.pipe),
      .decide   (decide_bus.pipe),
      .commit   (commit_bus.pipe),
      .mem      (mem_bus.pipe),
      .maint    (maint_bus.pipe),
      .err_corr (err_corr_bus.src),
      .err_fence(err_fence_bus.src),
      .init_done(init_done)
  );

  // ---- Protocol decisions and progress ----------------------------------------
  hk_race u_race (
      .clk           (clk),
      .rst_n         (unit_rst_n[RST_RACE]),
      .rst_progress_n(unit_rst_n[RST_PROGRESS]),
      .alloc_valid   (alloc_valid),
      .alloc_tid     (alloc_tid),
      .decide        (decide_bus.race),
      .trk           (trk_bus.race),
      .evt           (evt_bus.dst),
      .snpjob        (snpjob_bus.race),
      .rsp_out       (rsp_race_bus.src),
      .dat_out       (dat_race_bus.src),
      .mem           (mem_bus.race),
      .atom          (atom_bus.race),
      .io            (io_race_bus.race),
      .maint         (maint_bus.race),
      .stash         (stash_bus.race),
      .err_owner     (err_owner_bus.src),
      .err_out       (err_stray_bus.src)
  );

  // ---- Snoops -------------------------------------------------------------------
  hk_snoop u_snoop (
      .clk    (clk),
      .rst_n  (unit_rst_n[RST_SNOOP]),
      .job    (snpjob_bus.snp),
      .trk    (trk_bus.snp),
      .snp_out(snp_bus.src)
  );

  // ---- Memory master ------------------------------------------------------------
  hk_mem u_mem (
      .clk    (clk),
      .rst_n  (unit_rst_n[RST_MEM]),
      .cmd    (mem_bus.mem),
      .trk    (trk_bus.mem),
      .dbuf_wr(dbuf_wr_mem_bus.src),
      .dbuf_rd(dbuf_rd_mem_bus.src),
      .err    (err_mem_bus.src),
      .drain  (drain_bus.src),
      .awvalid(core_mem_awvalid),
      .awready(mem_awready),
      .awid   (mem_awid),
      .awaddr (mem_awaddr),
      .awlen  (mem_awlen),
      .awsize (mem_awsize),
      .awburst(mem_awburst),
      .awlock (mem_awlock),
      .awcache(mem_awcache),
      .awprot (mem_awprot),
      .awqos  (mem_awqos),
      .wvalid (core_mem_wvalid),
      .wready (mem_wready),
      .wdata  (mem_wdata),
      .wstrb  (mem_wstrb),
      .wlast  (mem_wlast),
      .wuser  (mem_wuser),
      .bvalid (mem_bvalid),
      .bready (core_mem_bready),
      .bid    (mem_bid),
      .bresp  (mem_bresp),
      .arvalid(core_mem_arvalid),
      .arready(mem_arready),
      .arid   (mem_arid),
      .araddr (mem_araddr),
      .arlen  (mem_arlen),
      .arsize (mem_arsize),
      .arburst(mem_arburst),
      .arlock (mem_arlock),
      .arcache(mem_arcache),
      .arprot (mem_arprot),
      .arqos  (mem_arqos),
      .rvalid (mem_rvalid),
      .rready (core_mem_rready),
      .rid    (mem_rid),
      .rdata  (mem_rdata),
      .rresp  (mem_rresp),
      .rlast  (mem_rlast),
      .ruser  (mem_ruser)
  );

  // ---- Data buffer --------------------------------------------------------------
  hk_dbuf u_dbuf (
      .clk       (clk),
      .rst_n     (unit_rst_n[RST_DBUF]),
      .open_valid(alloc_valid),
      .open_tid  (alloc_tid),
      .wr_in     (dbuf_wr_in_bus.dst),
      .wr_mem    (dbuf_wr_mem_bus.dst),
      .wr_atom   (dbuf_wr_atom_bus.dst),
      .wr_io     (dbuf_wr_io_bus.dst),
      .rd_out    (dbuf_rd_out_bus.dst),
      .rd_mem    (dbuf_rd_mem_bus.dst),
      .rd_atom   (dbuf_rd_atom_bus.dst),
      .rd_io     (dbuf_rd_io_bus.dst)
  );

  // ---- Far atomics --------------------------------------------------------------
  hk_atomic u_atomic (
      .clk    (clk),
      .rst_n  (unit_rst_n[RST_ATOMIC]),
      .ctl    (atom_bus.atom),
      .dbuf_rd(dbuf_rd_atom_bus.src),
      .dbuf_wr(dbuf_wr_atom_bus.src),
      .res_out(dat_atom_bus.src)
  );

  // ---- Outbound link ------------------------------------------------------------
  hk_egress u_egress (
      .clk        (clk),
      .rst_n      (unit_rst_n[RST_EGRESS]),
      .rsp_race   (rsp_race_bus.dst),
      .rsp_retry  (rsp_retry_bus.dst),
      .snp        (snp_bus.dst),
      .dat_race   (dat_race_bus.dst),
      .dat_atom   (dat_atom_bus.dst),
      .dbuf_rd    (dbuf_rd_out_bus.src),
      .out_valid  (core_lnk_out_valid),
      .out_ch     (lnk_out_ch),
      .out_hdr    (lnk_out_hdr),
      .out_data   (lnk_out_data),
      .out_crd_rtn(lnk_out_crd_rtn)
  );

  // ---- I/O slave ----------------------------------------------------------------
  hk_io #(
      .IO_ID_W(IO_ID_W)
  ) u_io (
      .clk      (clk),
      .rst_n    (unit_rst_n[RST_IO]),
      .slice_id (slice_id),
      .init_done(init_done),
      .trk      (io_trk_bus.io),
      .race     (io_race_bus.io),
      .dbuf_wr  (dbuf_wr_io_bus.src),
      .dbuf_rd  (dbuf_rd_io_bus.src),
      .stash    (stash_bus.io),
      .qos      (qos_bus.map_rd),
      .awvalid  (io_awvalid),
      .awready  (core_io_awready),
      .awid     (io_awid),
      .awaddr   (io_awaddr),
      .awlen    (io_awlen),
      .awsize   (io_awsize),
      .awburst  (io_awburst),
      .awqos    (io_awqos),
      .awuser   (io_awuser),
      .wvalid   (io_wvalid),
      .wready   (core_io_wready),
      .wdata    (io_wdata),
      .wstrb    (io_wstrb),
      .wlast    (io_wlast),
      .bvalid   (core_io_bvalid),
      .bready   (io_bready),
      .bid      (io_bid),
      .bresp    (io_bresp),
      .arvalid  (io_arvalid),
      .arready  (core_io_arready),
      .arid     (io_arid),
      .araddr   (io_araddr),
      .arlen    (io_arlen),
      .arsize   (io_arsize),
      .arburst  (io_arburst),
      .arqos    (io_arqos),
      .rvalid   (core_io_rvalid),
      .rready   (io_rready),
      .rid      (io_rid),
      .rdata    (io_rdata),
      .rresp    (io_rresp),
      .rlast    (io_rlast)
  );

  // ---- Maintenance port -------------------------------------------------------------
  hk_maint u_maint (
      .clk      (clk),
      .rst_n    (unit_rst_n[RST_MAINT]),
      .slice_id (slice_id),
      .psel     (apb_psel),
      .penable  (apb_penable),
      .pwrite   (apb_pwrite),
      .paddr    (apb_paddr),
      .pwdata   (apb_pwdata),
      .prdata   (apb_prdata),
      .pready   (core_apb_pready),
      .pslverr  (core_apb_pslverr),
      .irq      (irq),
      .walk     (maint_bus.maint),
      .stash    (stash_bus.maint),
      .qos      (qos_bus.maint),
      .drain    (drain_bus.dst),
      .err_corr (err_corr_bus.dst),
      .err_fence(err_fence_bus.dst),
      .err_mem  (err_mem_bus.dst),
      .err_in   (err_in_bus.dst),
      .err_owner(err_owner_bus.dst),
      .err_stray(err_stray_bus.dst),
      .err_credit(err_credit_bus.dst)
  );

endmodule
