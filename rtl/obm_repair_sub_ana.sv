// Repair sub-analyzer step

module obm_repair_sub_ana
  import obm_repair_pkg::*;
#(
    parameter int unsigned ORDER = 0
) (
    input logic [           1:0]               free_row_i,
    input logic [           1:0]               free_io_i,
    input logic [OBR_ADDR_W-1:0]               row_i,
    input logic [           4:0][OBR_IO_W-1:0] io_i,
    input logic [           2:0]               io_count_i,

    input logic [1:0]                 row_valid_i,
    input logic [1:0][OBR_ADDR_W-1:0] row_addr_i,
    input logic [1:0]                 io_valid_i,
    input logic [1:0][  OBR_IO_W-1:0] io_addr_i,
    input logic [2:0]                 pos_i,
    input logic                       failed_i,

    output logic [1:0]                 row_valid_o,
    output logic [1:0][OBR_ADDR_W-1:0] row_addr_o,
    output logic [1:0]                 io_valid_o,
    output logic [1:0][  OBR_IO_W-1:0] io_addr_o,
    output logic [2:0]                 pos_o,
    output logic                       failed_o,
    output logic [2:0]                 new_spares_o
);

  localparam int unsigned LAST_POS = 4;

  // Letter C positions of each order, bit p set for C
  function automatic logic [3:0] io_letters(int unsigned order);
    case (order)
      0: return 4'b1100;
      1: return 4'b1010;
      2: return 4'b0110;
      3: return 4'b1001;
      4: return 4'b0101;
      default: return 4'b0011;
    endcase
  endfunction

  localparam logic [3:0] IO_LETTERS = io_letters(ORDER);

  logic                     row_hit;
  logic [4:0]               uncovered;
  logic [1:0]               left;
  logic [1:0][OBR_IO_W-1:0] first_io;
  logic                     io_taken;

  // Check the row and each failing IO against the covering spares
  always_comb begin
    row_hit = 1'b0;
    for (int unsigned i = 0; i < 2; i++) begin
      row_hit = row_hit | (row_valid_i[i] && (row_addr_i[i] == row_i));
    end
    for (int unsigned j = 0; j < 5; j++) begin
      uncovered[j] = (32'(io_count_i) > j);
      for (int unsigned i = 0; i < 2; i++) begin
        if (io_valid_i[i] && (io_addr_i[i] == io_i[j])) begin
          uncovered[j] = 1'b0;
        end
      end
    end
  end

  // Keep the first two uncovered IOs and a count saturated at three
  always_comb begin
    left     = '0;
    first_io = '0;
    for (int unsigned j = 0; j < 5; j++) begin
      if (uncovered[j] && (left != 2'd3)) begin
        if (left == 2'd0) begin
          first_io[0] = io_i[j];
        end else if (left == 2'd1) begin
          first_io[1] = io_i[j];
        end
        left = left + 2'd1;
      end
    end
  end

  // Take letters until the record is covered
  always_comb begin
    logic [1:0] remain;
    row_valid_o = row_valid_i;
    row_addr_o  = row_addr_i;
    io_valid_o  = io_valid_i;
    io_addr_o   = io_addr_i;
    pos_o       = pos_i;
    failed_o    = failed_i;
    io_taken    = 1'b0;
    remain      = (failed_i || row_hit) ? 2'd0 : left;
    for (int unsigned step = 0; step < 3; step++) begin
      if (remain != 2'd0 && !failed_o) begin
        if (32'(pos_o) >= LAST_POS) begin
          failed_o = 1'b1;
        end else if (!IO_LETTERS[pos_o[1:0]]) begin
          if (free_row_i[0] && !row_valid_o[0]) begin
            row_valid_o[0] = 1'b1;
            row_addr_o[0]  = row_i;
          end else if (free_row_i[1] && !row_valid_o[1]) begin
            row_valid_o[1] = 1'b1;
            row_addr_o[1]  = row_i;
          end else begin
            failed_o = 1'b1;
          end
          remain = 2'd0;
          pos_o  = pos_o + 3'd1;
        end else begin
          if (free_io_i[0] && !io_valid_o[0]) begin
            io_valid_o[0] = 1'b1;
            io_addr_o[0]  = first_io[io_taken];
          end else if (free_io_i[1] && !io_valid_o[1]) begin
            io_valid_o[1] = 1'b1;
            io_addr_o[1]  = first_io[io_taken];
          end else begin
            failed_o = 1'b1;
          end
          io_taken = 1'b1;
          remain   = remain - 2'd1;
          pos_o    = pos_o + 3'd1;
        end
      end
    end
  end

  // Count the spares this order added to the table row
  assign new_spares_o = 3'(row_valid_i[0] & free_row_i[0]) + 3'(row_valid_i[1] & free_row_i[1]) +
      3'(io_valid_i[0] & free_io_i[0]) + 3'(io_valid_i[1] & free_io_i[1]);

endmodule
