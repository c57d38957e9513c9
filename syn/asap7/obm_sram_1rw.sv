// One-port RAM mapped to ASAP7 fakeram7 macros

module obm_sram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  // Arrays up to this size stay in flops, because the flow refuses larger memories
  localparam int unsigned FlopMaxBits = 4096;

  // Candidate macros, footprint in um^2 including the 2 um placement halo
  localparam int unsigned NumMacros = 7;
  typedef int unsigned macro_table_t[NumMacros];
  localparam macro_table_t MacroDepth = '{64, 64, 64, 128, 256, 256, 2048};
  localparam macro_table_t MacroWidth = '{21, 25, 28, 64, 32, 34, 39};
  localparam macro_table_t MacroArea = '{145, 171, 186, 530, 569, 595, 4151};

  // Limit the banks so that the read select stays a 16-way mux after the macro output
  localparam int unsigned MaxBanks = 16;

  // Pick the macro with the least total footprint, then the fewest instances
  function automatic int unsigned pick_macro();
    int unsigned best = NumMacros - 1;
    int unsigned best_area = '1;
    int unsigned best_count = '1;
    for (int unsigned m = 0; m < NumMacros; m++) begin
      int unsigned banks = (DEPTH + MacroDepth[m] - 1) / MacroDepth[m];
      int unsigned slices = (WIDTH + MacroWidth[m] - 1) / MacroWidth[m];
      int unsigned count = banks * slices;
      int unsigned area = count * MacroArea[m];
      if (banks <= MaxBanks && (area < best_area || (area == best_area && count < best_count)))
      begin
        best = m;
        best_area = area;
        best_count = count;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= FlopMaxBits) begin : gen_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Write, or read into the output register
    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem[addr_i];
        end
      end
    end

  end else begin : gen_macros

    localparam int unsigned Macro = pick_macro();
    localparam int unsigned BankDepth = MacroDepth[Macro];
    localparam int unsigned SliceWidth = MacroWidth[Macro];
    localparam int unsigned Banks = (DEPTH + BankDepth - 1) / BankDepth;
    localparam int unsigned Slices = (WIDTH + SliceWidth - 1) / SliceWidth;
    localparam int unsigned OffsetW = $clog2(BankDepth);
    localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned RowW = Slices * SliceWidth;

    logic [OffsetW-1:0] offset;
    logic [  BankW-1:0] bank;
    logic [  BankW-1:0] bank_q;
    logic [   RowW-1:0] row_wdata;
    logic [   RowW-1:0] row_rdata [Banks];
    logic [   RowW-1:0] read_row;

    // Split the address into bank and word
    if (Banks > 1) begin : gen_bank_addr
      assign offset = addr_i[OffsetW-1:0];
      assign bank   = BankW'(addr_i[AW-1:OffsetW]);
    end else begin : gen_one_bank
      assign offset = OffsetW'(addr_i);
      assign bank   = '0;
    end

    assign row_wdata = RowW'(wdata_i);

    // Register the bank every cycle, because read data is only defined after a read and
    // an enable would put ce and we in front of this flop
    always_ff @(posedge clk_i) begin
      bank_q <= bank;
    end

    // Gate the write enable and the word address per bank as well as the enable. A shared
    // net to every macro of a deep array misses the mission budget before placement.
    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      logic               bank_hit;
      logic               bank_ce;
      logic               bank_we;
      logic [OffsetW-1:0] bank_offset;
      assign bank_hit    = (bank == BankW'(b));
      assign bank_ce     = ce_i && bank_hit;
      assign bank_we     = we_i && bank_hit;
      assign bank_offset = offset & {OffsetW{bank_hit}};

      for (genvar s = 0; s < Slices; s++) begin : gen_slice
        localparam int unsigned Low = s * SliceWidth;

        case (Macro)
          0: begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (bank_we),
                .addr_in(bank_offset),
                .wd_in  (row_wdata[Low+:SliceWidth]),
                .rd_out (row_rdata[b][Low+:SliceWidth])
            );
          end
          1: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (bank_we),
                .addr_in(bank_offset),
                .wd_in  (row_wdata[Low+:SliceWidth]),
                .rd_out (row_rdata[b][Low+:SliceWidth])
            );
          end
          2: begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (bank_we),
                .addr_in(bank_offset),
                .wd_in  (row_wdata[Low+:SliceWidth]),
                .rd_out (row_rdata[b][Low+:SliceWidth])
            );
          end
          3: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (bank_we),
                .addr_in(bank_offset),
                .wd_in  (row_wdata[Low+:SliceWidth]),
                .rd_out (row_rdata[b][Low+:SliceWidth])
            );
          end
          4: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (bank_we),
                .addr_in(bank_offset),
                .wd_in  (row_wdata[Low+:SliceWidth]),
                .rd_out (row_rdata[b][Low+:SliceWidth])
            );
          end
          5: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (bank_we),
                .addr_in(bank_offset),
                .wd_in  (row_wdata[Low+:SliceWidth]),
                .rd_out (row_rdata[b][Low+:SliceWidth])
            );
          end
          default:
          begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (bank_we),
                .addr_in(bank_offset),
                .wd_in  (row_wdata[Low+:SliceWidth]),
                .rd_out (row_rdata[b][Low+:SliceWidth])
            );
          end
        endcase
      end
    end

    // Select the bank that was read
    assign read_row = row_rdata[bank_q];

    assign rdata_o  = read_row[WIDTH-1:0];

  end

endmodule
