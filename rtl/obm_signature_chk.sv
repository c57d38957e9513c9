// Signature unit checker

module obm_signature_chk
  import obm_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           start,
    input logic           stop,
    input logic           busy,
    input obm_fail_mask_t fail_mask,
    input obm_cmp_e       first_pair,
    input logic           close,
    input logic           compare
);

  // Check the build range
  if (WIDTH < OBM_MIN_WIDTH || WIDTH > OBM_MAX_WIDTH) begin : gen_width_check
    $error("obm_signature: WIDTH %0d outside %0d..%0d", WIDTH, OBM_MIN_WIDTH, OBM_MAX_WIDTH);
  end

  logic compare_close;
  assign compare_close = close && compare;

  // Drop busy within two cycles of a last word
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      compare_close ##1 !compare_close ##1 !compare_close |-> !busy)
  else $error("busy held past a closed compare");

  // Raise busy on the closing word
  assert property (@(posedge clk_i) disable iff (!rst_ni) compare_close |-> busy)
  else $error("busy low on a closing compare");

  // Only gain mask bits between starts
  assert property (@(posedge clk_i) disable iff (!rst_ni) !start |=> (fail_mask & $past(
      fail_mask
  )) == $past(
      fail_mask
  ))
  else $error("fail mask lost a bit without a start");

  // Clear the capture on start
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |=> fail_mask == '0 && first_pair == CMP_S1B_S1 && !busy)
  else $error("start did not clear the capture");

  // Report the lowest failing compare
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_mask == '0 |-> first_pair == CMP_S1B_S1)
  else $error("first pair set with an empty mask");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fail_mask != '0 |-> fail_mask[first_pair] &&
      (fail_mask & ((OBM_NUM_CMP'(1) << first_pair) - OBM_NUM_CMP'(1))) == '0)
  else $error("first pair is not the lowest failing compare");

  // Cancel a pending compare on stop
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop |=> !busy)
  else $error("compare survived a stop");

endmodule

bind obm_signature obm_signature_chk #(
    .WIDTH(WIDTH)
) u_obm_signature_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .start     (sig.start),
    .stop      (sig.stop),
    .busy      (sig.busy),
    .fail_mask (sig.fail_mask),
    .first_pair(sig.first_pair),
    .close     (close),
    .compare   (compare)
);
