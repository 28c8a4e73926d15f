// ============================================================================
// ow_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module ow_ram_sp #(
    parameter  int unsigned WIDTH  = 256,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // Tile shape, 64 or 256 words by depth
  localparam int unsigned SHALLOW_WORDS = 64;
  localparam int unsigned DEEP_WORDS = 256;
  localparam bit SHALLOW = (DEPTH <= SHALLOW_WORDS);
  localparam int unsigned TILE_WORDS = SHALLOW ? SHALLOW_WORDS : DEEP_WORDS;
  localparam int unsigned TILE_WIDTH = 256;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_WORDS);

  localparam int unsigned TILE_ROWS = (DEPTH + TILE_WORDS - 1) / TILE_WORDS;
  localparam int unsigned TILE_COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned PADDED_W = TILE_COLUMNS * TILE_WIDTH;

  if (WIDTH * DEPTH > FLOP_MAX_BITS) begin : g_macro

    // ========================================================================
    // Macro tiles
    // ========================================================================
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [  TILE_ROWS-1:0] tile_enable;
    logic [   PADDED_W-1:0] wdata_padded;
    logic [   PADDED_W-1:0] tile_rdata   [TILE_ROWS];

    assign wdata_padded = PADDED_W'(wdata);

    // The platform macros have no write mask pin, so every write is a whole word
    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar column = 0; column < TILE_COLUMNS; column++) begin : g_column
        if (SHALLOW) begin : g_64x256
          fakeram7_64x256 u_tile (
              .clk    (clk),
              .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .we_in  (we),
              .ce_in  (tile_enable[row]),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_tile (
              .clk    (clk),
              .rd_out (tile_rdata[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .we_in  (we),
              .ce_in  (tile_enable[row]),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[column*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // ========================================================================
    // Row select
    // ========================================================================
    if (TILE_ROWS > 1) begin : g_rows
      localparam int unsigned ROW_SEL_W = $clog2(TILE_ROWS);
      localparam int unsigned ROW_SLOTS = 2 ** ROW_SEL_W;

      logic [ROW_SEL_W-1:0] row_sel;
      logic [ROW_SEL_W-1:0] row_sel_q;
      logic [ PADDED_W-1:0] row_rdata [ROW_SLOTS];

      assign tile_addr = addr[TILE_ADDR_W-1:0];
      assign row_sel   = ROW_SEL_W'(addr >> TILE_ADDR_W);

      // Output mux select follows the macro output register
      always_ff @(posedge clk) begin
        if (en && !we) begin
          row_sel_q <= row_sel;
        end
      end

      // Slots past the last row read as zero, so the select never runs off
      // the end of the array.
      for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_slot
        if (slot < TILE_ROWS) begin : g_tile
          assign tile_enable[slot] = en && (row_sel == ROW_SEL_W'(slot));
          assign row_rdata[slot]   = tile_rdata[slot];
        end else begin : g_empty
          assign row_rdata[slot] = '0;
        end
      end

      assign rdata = WIDTH'(row_rdata[row_sel_q]);

    end else begin : g_one_row
      assign tile_addr   = TILE_ADDR_W'(addr);
      assign tile_enable = en;
      assign rdata       = WIDTH'(tile_rdata[0]);
    end

  end else begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================
    logic [WIDTH-1:0] words[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        words[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= words[addr];
      end
    end

  end

endmodule
