// ============================================================================
// ow_trn_codes_store.sv : master copy of every code
// ============================================================================

module ow_trn_codes_store
  import ow_trn_pkg::*;
#(
    parameter int unsigned BYTE_KINDS = 5
) (
    input logic clk,
    input logic rst_n,

    // Code accepted by the PHY
    input logic  write,
    input code_t code,

    // Register read
    input  logic       [      RANK_W-1:0] read_rank,
    input  code_kind_e                    read_kind,
    input  logic       [CODE_INDEX_W-1:0] read_index,
    output logic       [      CODE_W-1:0] read_value,

    // Codes of one rank for the sequencer
    input  logic [    RANK_W-1:0]                          rank_select,
    output logic [BYTE_KINDS-1:0][BYTES-1:0][  CODE_W-1:0] rank_codes,
    output logic [           1:0][ BITS-1:0][DESKEW_W-1:0] rank_deskews
);

  // ==========================================================================
  // Arrays
  // ==========================================================================
  // Each kind is kept in its own field width. Every array is under the flop
  // limit of the RAM wrapper, so all of them are flops with reset.
  logic [ RANKS-1:0][BYTES-1:0][    WL_W-1:0] wl_code;
  logic [ RANKS-1:0][BYTES-1:0][  GATE_W-1:0] gate_code;
  logic [ RANKS-1:0][BYTES-1:0][ DELAY_W-1:0] rd_dqs_code;
  logic [ RANKS-1:0][BYTES-1:0][ DELAY_W-1:0] wr_dq_code;
  logic [ RANKS-1:0][BYTES-1:0][  VREF_W-1:0] rd_vref_code;
  logic [ RANKS-1:0][ BITS-1:0][DESKEW_W-1:0] rd_deskew_code;
  logic [ RANKS-1:0][ BITS-1:0][DESKEW_W-1:0] wr_deskew_code;

  // ==========================================================================
  // Write
  // ==========================================================================
  logic                                       byte_index_ok;
  logic                                       bit_index_ok;
  logic [BYTE_W-1:0]                          write_byte;
  logic [ BIT_W-1:0]                          write_bit;

  assign byte_index_ok = code.index < CODE_INDEX_W'(BYTES);
  assign bit_index_ok  = code.index < CODE_INDEX_W'(BITS);
  assign write_byte    = code.index[BYTE_W-1:0];
  assign write_bit     = code.index[BIT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wl_code        <= '0;
      gate_code      <= '0;
      rd_dqs_code    <= '0;
      wr_dq_code     <= '0;
      rd_vref_code   <= '0;
      rd_deskew_code <= '0;
      wr_deskew_code <= '0;
    end else if (write) begin
      case (code.kind)
        CODE_WL: begin
          if (byte_index_ok) begin
            wl_code[code.rank][write_byte] <= code.value[WL_W-1:0];
          end
        end
        CODE_GATE: begin
          if (byte_index_ok) begin
            gate_code[code.rank][write_byte] <= code.value[GATE_W-1:0];
          end
        end
        CODE_RD_DQS: begin
          if (byte_index_ok) begin
            rd_dqs_code[code.rank][write_byte] <= code.value[DELAY_W-1:0];
          end
        end
        CODE_WR_DQ: begin
          if (byte_index_ok) begin
            wr_dq_code[code.rank][write_byte] <= code.value[DELAY_W-1:0];
          end
        end
        CODE_RD_VREF: begin
          if (byte_index_ok) begin
            rd_vref_code[code.rank][write_byte] <= code.value[VREF_W-1:0];
          end
        end
        CODE_RD_DESKEW: begin
          if (bit_index_ok) begin
            rd_deskew_code[code.rank][write_bit] <= code.value[DESKEW_W-1:0];
          end
        end
        CODE_WR_DESKEW: begin
          if (bit_index_ok) begin
            wr_deskew_code[code.rank][write_bit] <= code.value[DESKEW_W-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Read
  // ==========================================================================
  logic              read_byte_ok;
  logic              read_bit_ok;
  logic [BYTE_W-1:0] read_byte;
  logic [ BIT_W-1:0] read_bit;
  logic [CODE_W-1:0] read_next;

  assign read_byte_ok = read_index < CODE_INDEX_W'(BYTES);
  assign read_bit_ok  = read_index < CODE_INDEX_W'(BITS);
  assign read_byte    = read_index[BYTE_W-1:0];
  assign read_bit     = read_index[BIT_W-1:0];

  // Read as an AND-OR over the entries, so no index runs past an array end
  always_comb begin
    read_next = '0;
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      if (read_byte_ok && read_byte == BYTE_W'(byte_index)) begin
        case (read_kind)
          CODE_WL:      read_next |= CODE_W'(wl_code[read_rank][byte_index]);
          CODE_GATE:    read_next |= CODE_W'(gate_code[read_rank][byte_index]);
          CODE_RD_DQS:  read_next |= CODE_W'(rd_dqs_code[read_rank][byte_index]);
          CODE_WR_DQ:   read_next |= CODE_W'(wr_dq_code[read_rank][byte_index]);
          CODE_RD_VREF: read_next |= CODE_W'(rd_vref_code[read_rank][byte_index]);
          default:      ;
        endcase
      end
    end
    for (int bit_index = 0; bit_index < BITS; bit_index++) begin
      if (read_bit_ok && read_bit == BIT_W'(bit_index)) begin
        case (read_kind)
          CODE_RD_DESKEW: read_next |= CODE_W'(rd_deskew_code[read_rank][bit_index]);
          CODE_WR_DESKEW: read_next |= CODE_W'(wr_deskew_code[read_rank][bit_index]);
          default:        ;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_value <= '0;
    end else begin
      read_value <= read_next;
    end
  end

  // ==========================================================================
  // Rank read
  // ==========================================================================
  always_comb begin
    for (int byte_index = 0; byte_index < BYTES; byte_index++) begin
      rank_codes[CODE_WL][byte_index]      = CODE_W'(wl_code[rank_select][byte_index]);
      rank_codes[CODE_GATE][byte_index]    = CODE_W'(gate_code[rank_select][byte_index]);
      rank_codes[CODE_RD_DQS][byte_index]  = CODE_W'(rd_dqs_code[rank_select][byte_index]);
      rank_codes[CODE_WR_DQ][byte_index]   = CODE_W'(wr_dq_code[rank_select][byte_index]);
      rank_codes[CODE_RD_VREF][byte_index] = CODE_W'(rd_vref_code[rank_select][byte_index]);
    end
    rank_deskews[0] = rd_deskew_code[rank_select];
    rank_deskews[1] = wr_deskew_code[rank_select];
  end

endmodule
