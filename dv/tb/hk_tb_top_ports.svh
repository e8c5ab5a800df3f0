// ============================================================================
// hk_tb_top_ports.svh  Signals of every hk_top port
// ============================================================================

// The includer declares clk and rst_n, the localparam IO_ID_W and the type
// lnk_ch_t of the two link channel fields.
slice_t                slice_id;

// ---- Links ---------------------------------------------------------------------
logic                  lnk_in_valid;
lnk_ch_t               lnk_in_ch;
logic  [   HDR_W-1:0]  lnk_in_hdr;
beat_t                 lnk_in_data;
logic  [  NUM_CH-1:0]  lnk_in_crd_rtn;
logic                  lnk_out_valid;
lnk_ch_t               lnk_out_ch;
logic  [   HDR_W-1:0]  lnk_out_hdr;
beat_t                 lnk_out_data;
logic  [  NUM_CH-1:0]  lnk_out_crd_rtn;

// ---- Memory AXI ----------------------------------------------------------------
logic                  mem_awvalid;
logic                  mem_awready;
logic  [         3:0]  mem_awid;
addr_t                 mem_awaddr;
logic  [         7:0]  mem_awlen;
logic  [         2:0]  mem_awsize;
logic  [         1:0]  mem_awburst;
logic                  mem_awlock;
logic  [         3:0]  mem_awcache;
logic  [         2:0]  mem_awprot;
qos_t                  mem_awqos;
logic                  mem_wvalid;
logic                  mem_wready;
beat_t                 mem_wdata;
logic  [DATA_W/8-1:0]  mem_wstrb;
logic                  mem_wlast;
logic                  mem_wuser;
logic                  mem_bvalid;
logic                  mem_bready;
logic  [         3:0]  mem_bid;
logic  [         1:0]  mem_bresp;
logic                  mem_arvalid;
logic                  mem_arready;
logic  [         4:0]  mem_arid;
addr_t                 mem_araddr;
logic  [         7:0]  mem_arlen;
logic  [         2:0]  mem_arsize;
logic  [         1:0]  mem_arburst;
logic                  mem_arlock;
logic  [         3:0]  mem_arcache;
logic  [         2:0]  mem_arprot;
qos_t                  mem_arqos;
logic                  mem_rvalid;
logic                  mem_rready;
logic  [         4:0]  mem_rid;
beat_t                 mem_rdata;
logic  [         1:0]  mem_rresp;
logic                  mem_rlast;
logic                  mem_ruser;

// ---- I/O AXI -------------------------------------------------------------------
logic                  io_awvalid;
logic                  io_awready;
logic  [ IO_ID_W-1:0]  io_awid;
addr_t                 io_awaddr;
logic  [         7:0]  io_awlen;
logic  [         2:0]  io_awsize;
logic  [         1:0]  io_awburst;
logic                  io_awlock;
logic  [         3:0]  io_awcache;
logic  [         2:0]  io_awprot;
qos_t                  io_awqos;
stash_req_t            io_awuser;
logic                  io_wvalid;
logic                  io_wready;
beat_t                 io_wdata;
logic  [DATA_W/8-1:0]  io_wstrb;
logic                  io_wlast;
logic                  io_bvalid;
logic                  io_bready;
logic  [ IO_ID_W-1:0]  io_bid;
logic  [         1:0]  io_bresp;
logic                  io_arvalid;
logic                  io_arready;
logic  [ IO_ID_W-1:0]  io_arid;
addr_t                 io_araddr;
logic  [         7:0]  io_arlen;
logic  [         2:0]  io_arsize;
logic  [         1:0]  io_arburst;
logic                  io_arlock;
logic  [         3:0]  io_arcache;
logic  [         2:0]  io_arprot;
qos_t                  io_arqos;
logic                  io_rvalid;
logic                  io_rready;
logic  [ IO_ID_W-1:0]  io_rid;
beat_t                 io_rdata;
logic  [         1:0]  io_rresp;
logic                  io_rlast;

// ---- APB and interrupt ---------------------------------------------------------
logic                  apb_psel;
logic                  apb_penable;
logic                  apb_pwrite;
logic  [        11:0]  apb_paddr;
logic  [        31:0]  apb_pwdata;
logic  [        31:0]  apb_prdata;
logic                  apb_pready;
logic                  apb_pslverr;
logic                  irq;
