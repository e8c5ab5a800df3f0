// ============================================================================
// hk_sram.sv  Single-port RAM wrapper
// ============================================================================

// Read data holds until the next read and is not defined after a write cycle.
module hk_sram #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int FLOP_BITS = 4096;
  localparam int MACRO_W = 256;
  localparam int SHORT_DEPTH = 64;
  localparam int TALL_DEPTH = 256;
  localparam int MACRO_DEPTH = (DEPTH <= SHORT_DEPTH) ? SHORT_DEPTH : TALL_DEPTH;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int TILE_ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int TILE_COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int TILE_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam int WIDE_W = TILE_COLS * MACRO_W;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flop

    // ---- Flop array --------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end

  end else begin : g_macro

    // ---- Macro tiles -------------------------------------------------------
    logic [  TILE_W-1:0] tile;
    logic [MACRO_AW-1:0] macro_addr;
    logic [  WIDE_W-1:0] wide_wdata;
    logic [  WIDE_W-1:0] wide_rdata [TILE_ROWS];

    assign macro_addr = MACRO_AW'(addr);
    assign wide_wdata = WIDE_W'(wdata);

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      logic tile_ce;

      assign tile_ce = ce && (tile == TILE_W'(r));

      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        if (MACRO_DEPTH == SHORT_DEPTH) begin : g_short
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (wide_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end else begin : g_tall
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[c*MACRO_W+:MACRO_W]),
              .rd_out (wide_rdata[r][c*MACRO_W+:MACRO_W])
          );
        end
      end
    end

    // ---- Read data ---------------------------------------------------------
    logic [WIDE_W-1:0] read_word;

    if (TILE_ROWS > 1) begin : g_tile_select
      logic [TILE_W-1:0] read_tile;

      assign tile = addr[ADDR_W-1:MACRO_AW];

      always_ff @(posedge clk) begin
        if (ce && !we) read_tile <= tile;
      end

      assign read_word = wide_rdata[read_tile];
    end else begin : g_single_tile
      assign tile      = '0;
      assign read_word = wide_rdata[0];
    end

    assign rdata = read_word[WIDTH-1:0];

    if (WIDE_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^read_word[WIDE_W-1:WIDTH];
    end

  end

endmodule
