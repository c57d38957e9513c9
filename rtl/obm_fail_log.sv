// Fail log FIFO

module obm_fail_log
  import obm_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         push_i,
    input  obm_log_entry_t               entry_i,
    input  logic                         pop_i,
    input  logic                         overflow_clear_i,
    output obm_log_entry_t               head_o,
    output logic                         empty_o,
    output logic           [COUNT_W-1:0] count_o,
    output logic                         overflow_o
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  obm_log_entry_t entries_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic overflow_q;

  logic do_pop;
  logic do_push;
  logic drop;
  logic full;

  // Pop first, so a full log with a pop still takes the push
  assign empty_o = (count_q == '0);
  assign full = (count_q == FULL_COUNT);
  assign do_pop = pop_i && !empty_o;
  assign do_push = push_i && (!full || do_pop);
  assign drop = push_i && full && !do_pop;

  // Store entries
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      entries_q[write_ptr_q] <= entry_i;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (do_push) begin
        write_ptr_q <= (write_ptr_q == LAST_PTR) ? '0 : write_ptr_q + 1'b1;
      end
      if (do_pop) begin
        read_ptr_q <= (read_ptr_q == LAST_PTR) ? '0 : read_ptr_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_q <= count_q + 1'b1;
      end else if (do_pop && !do_push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Keep overflow sticky, a drop wins over a clear
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if (drop) begin
      overflow_q <= 1'b1;
    end else if (overflow_clear_i) begin
      overflow_q <= 1'b0;
    end
  end

  assign head_o = entries_q[read_ptr_q];
  assign count_o = count_q;
  assign overflow_o = overflow_q;

endmodule
