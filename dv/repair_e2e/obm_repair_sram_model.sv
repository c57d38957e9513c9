// SRAM model with spare rows and spare IOs

module obm_repair_sram_model
  import obm_repair_pkg::*;
  import obm_repair_e2e_pkg::*;
#(
    parameter int unsigned MEM = 0,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ROW_MUX = 4,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned SPARE_IOS = 2
) (
    input  logic                    clk_i,
    input  logic                    req_i,
    input  logic                    we_i,
    input  logic [            13:0] addr_i,
    input  logic [       E2E_W-1:0] wdata_i,
    output logic [       E2E_W-1:0] rdata_o,
    input  logic                    loaded_i,
    input  logic [             1:0] row_en_i,
    input  logic [2*OBR_ADDR_W-1:0] row_addr_i,
    input  logic [             1:0] io_en_i,
    input  logic [  2*OBR_IO_W-1:0] io_addr_i
);
  localparam int unsigned SHIFT = obr_log2(ROW_MUX);
  localparam int unsigned ROW_SLOTS = SPARE_ROWS > 0 ? SPARE_ROWS : 1;
  localparam int unsigned IO_SLOTS = SPARE_IOS > 0 ? SPARE_IOS : 1;

  bit [WIDTH-1:0] main_cells[DEPTH];
  bit [WIDTH-1:0] row_cells[ROW_SLOTS][ROW_MUX];
  bit [DEPTH-1:0] io_cells[IO_SLOTS];

  // Accesses that reached each kind of cell, for the log
  int unsigned row_hits;
  int unsigned io_hits;

  // Random power-up contents
  initial begin
    for (int w = 0; w < DEPTH; w++) begin
      for (int b = 0; b < WIDTH; b++) main_cells[w][b] = 1'($urandom);
    end
    for (int i = 0; i < ROW_SLOTS; i++) begin
      for (int w = 0; w < ROW_MUX; w++) begin
        for (int b = 0; b < WIDTH; b++) row_cells[i][w][b] = 1'($urandom);
      end
    end
    for (int i = 0; i < IO_SLOTS; i++) begin
      for (int w = 0; w < DEPTH; w++) io_cells[i][w] = 1'($urandom);
    end
    row_hits = 0;
    io_hits  = 0;
    rdata_o  = '0;
  end

  // Spare row that replaces a physical row, the higher enabled index wins
  function automatic int spare_row_of(int unsigned row);
    int found = -1;
    for (int i = 0; i < SPARE_ROWS; i++) begin
      if (loaded_i && row_en_i[i] && row_addr_i[i*OBR_ADDR_W+:OBR_ADDR_W] == OBR_ADDR_W'(row))
        found = i;
    end
    return found;
  endfunction

  // Spare IO that replaces a bit position, the higher enabled index wins
  function automatic int spare_io_of(int unsigned bitpos);
    int found = -1;
    for (int i = 0; i < SPARE_IOS; i++) begin
      if (loaded_i && io_en_i[i] && io_addr_i[i*OBR_IO_W+:OBR_IO_W] == OBR_IO_W'(bitpos)) found = i;
    end
    return found;
  endfunction

  // Stuck cells of this memory by region and word, rebuilt when the list changes
  bit [WIDTH-1:0] stuck_mask[longint];
  bit [WIDTH-1:0] stuck_value[longint];
  int unsigned    stuck_seen = '1;

  function automatic longint stuck_key(region_e region, int unsigned index, int unsigned word);
    return (longint'(region) << 40) | (longint'(index) << 32) | longint'(word);
  endfunction

  function automatic void stuck_refresh();
    if (stuck_seen == pred.stuck_version) return;
    stuck_seen = pred.stuck_version;
    stuck_mask.delete();
    stuck_value.delete();
    foreach (pred.stuck_list[i]) begin
      if (pred.stuck_list[i].mem == MEM && pred.stuck_list[i].bitpos < WIDTH) begin
        // A spare IO cell keeps its one bit at position 0
        automatic
        longint
        key = stuck_key(
            pred.stuck_list[i].region, pred.stuck_list[i].index, pred.stuck_list[i].word
        );
        automatic
        int unsigned
        bitpos = pred.stuck_list[i].region == REGION_IO ? 0 : pred.stuck_list[i].bitpos;
        if (!stuck_mask.exists(key)) begin
          stuck_mask[key]  = '0;
          stuck_value[key] = '0;
        end
        stuck_mask[key][bitpos]  = 1'b1;
        stuck_value[key][bitpos] = pred.stuck_list[i].value;
      end
    end
  endfunction

  // Word of one region with its stuck cells applied
  function automatic bit [WIDTH-1:0] stuck_apply(region_e region, int unsigned index,
                                                 int unsigned word, bit [WIDTH-1:0] data);
    automatic longint key = stuck_key(region, index, word);
    if (!stuck_mask.exists(key)) return data;
    return (data & ~stuck_mask[key]) | (stuck_value[key] & stuck_mask[key]);
  endfunction

  // One access per cycle, read data one cycle later. A spare row replaces every cell of its
  // row, the cells of the spare IOs in that row included, so spare IOs act only on words that
  // no spare row takes.
  always @(posedge clk_i) begin
    if (req_i) begin
      automatic int unsigned word = int'(addr_i) % DEPTH;
      automatic int unsigned local_word = word % ROW_MUX;
      automatic int row_spare = spare_row_of(word >> SHIFT);
      automatic bit [WIDTH-1:0] data;
      automatic bit [WIDTH-1:0] io_bits = '0;
      automatic int io_of_bit[WIDTH];
      stuck_refresh();

      // Bits taken by spare IOs, none in a spare row
      for (int b = 0; b < WIDTH; b++) begin
        io_of_bit[b] = spare_io_of(b);
        io_bits[b]   = io_of_bit[b] >= 0 && row_spare < 0;
      end

      // Word from the main array or the spare row
      if (row_spare >= 0) begin
        row_hits++;
        if (we_i) begin
          row_cells[row_spare][local_word] = (row_cells[row_spare][local_word] & io_bits) |
              (wdata_i[WIDTH-1:0] & ~io_bits);
        end
        data = stuck_apply(REGION_ROW, row_spare, local_word, row_cells[row_spare][local_word]);
      end else begin
        if (we_i) main_cells[word] = (main_cells[word] & io_bits) | (wdata_i[WIDTH-1:0] & ~io_bits);
        data = stuck_apply(REGION_MAIN, 0, word, main_cells[word]);
      end

      // Bits from the spare IOs
      if (io_bits != '0) begin
        io_hits++;
        for (int b = 0; b < WIDTH; b++) begin
          if (io_bits[b]) begin
            automatic int io_spare = io_of_bit[b];
            automatic bit [WIDTH-1:0] spare_bit;
            if (we_i) io_cells[io_spare][word] = wdata_i[b];
            spare_bit = '0;
            spare_bit[0] = io_cells[io_spare][word];
            spare_bit = stuck_apply(REGION_IO, io_spare, word, spare_bit);
            data[b] = spare_bit[0];
          end
        end
      end
      if (!we_i) rdata_o <= E2E_W'(data);
    end
  end
endmodule
