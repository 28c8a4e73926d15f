// ============================================================================
// ow_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module ow_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // fakeregfile_128x64 tile
  localparam int unsigned TILE_WORDS = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_ADDR_W = 7;

  localparam int unsigned TILE_ROWS = (DEPTH + TILE_WORDS - 1) / TILE_WORDS;
  localparam int unsigned TILE_COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned PADDED_W = TILE_COLUMNS * TILE_WIDTH;

  if (WIDTH * DEPTH > FLOP_MAX_BITS) begin : g_macro

    // ========================================================================
    // Macro tiles
    // ========================================================================
    logic [TILE_ADDR_W-1:0] tile_wr_addr;
    logic [TILE_ADDR_W-1:0] tile_rd_addr;
    logic [  TILE_ROWS-1:0] tile_wr_enable;
    logic [  TILE_ROWS-1:0] tile_rd_enable;
    logic [   PADDED_W-1:0] wr_data_padded;
    logic [   PADDED_W-1:0] tile_rd_data   [TILE_ROWS];

    assign wr_data_padded = PADDED_W'(wr_data);

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar column = 0; column < TILE_COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .rdata_out(tile_rd_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
            .wen_in   (tile_wr_enable[row]),
            .ren_in   (tile_rd_enable[row]),
            .raddr_in (tile_rd_addr),
            .waddr_in (tile_wr_addr),
            .wdata_in (wr_data_padded[column*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end

    // ========================================================================
    // Row select
    // ========================================================================
    if (TILE_ROWS > 1) begin : g_rows
      localparam int unsigned ROW_SEL_W = $clog2(TILE_ROWS);
      localparam int unsigned ROW_SLOTS = 2 ** ROW_SEL_W;

      logic [ROW_SEL_W-1:0] wr_row;
      logic [ROW_SEL_W-1:0] rd_row;
      logic [ROW_SEL_W-1:0] rd_row_q;
      logic [ PADDED_W-1:0] row_rd_data[ROW_SLOTS];

      assign tile_wr_addr = wr_addr[TILE_ADDR_W-1:0];
      assign tile_rd_addr = rd_addr[TILE_ADDR_W-1:0];
      assign wr_row       = ROW_SEL_W'(wr_addr >> TILE_ADDR_W);
      assign rd_row       = ROW_SEL_W'(rd_addr >> TILE_ADDR_W);

      // Output mux select follows the macro output register
      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      // Slots past the last row read as zero, so the select never runs off
      // the end of the array.
      for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_slot
        if (slot < TILE_ROWS) begin : g_tile
          assign tile_wr_enable[slot] = wr_en && (wr_row == ROW_SEL_W'(slot));
          assign tile_rd_enable[slot] = rd_en && (rd_row == ROW_SEL_W'(slot));
          assign row_rd_data[slot]    = tile_rd_data[slot];
        end else begin : g_empty
          assign row_rd_data[slot] = '0;
        end
      end

      assign rd_data = WIDTH'(row_rd_data[rd_row_q]);

    end else begin : g_one_row
      assign tile_wr_addr   = TILE_ADDR_W'(wr_addr);
      assign tile_rd_addr   = TILE_ADDR_W'(rd_addr);
      assign tile_wr_enable = wr_en;
      assign tile_rd_enable = rd_en;
      assign rd_data        = WIDTH'(tile_rd_data[0]);
    end

  end else begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================
    logic [WIDTH-1:0] words[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        words[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= words[rd_addr];
      end
    end

  end

endmodule
