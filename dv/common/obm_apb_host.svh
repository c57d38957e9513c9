// APB4 host for testbenches

`ifndef OBM_APB_HOST_SVH
`define OBM_APB_HOST_SVH

// Host-side APB4 pins, connected to the slave by the testbench top
interface obm_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

// Result of one transfer
typedef struct {
  logic [31:0] rdata;
  bit          slverr;
  int unsigned waits;
  bit          timeout;
  time         setup_time;
} obm_apb_result_t;

// Drives setup and access phases on the falling clock edge and samples PREADY, PRDATA and
// PSLVERR one time unit before the rising edge, so every DUT output has settled. Transfers
// from several threads are serialized by a semaphore. Back-to-back transfers take three
// cycles each when the slave inserts one wait state.
class obm_apb_host;
  virtual obm_apb_if       vif;
  string                   name;
  int unsigned             half_period;
  int unsigned             max_waits;
  int                      expect_waits;
  bit                      verbose;
  int unsigned             errors;
  int unsigned             transfers;
  semaphore                lock;
  time                     idle_at;
  logic              [2:0] default_prot;

  function new(virtual obm_apb_if vif, int unsigned half_period = 5, string name = "apb");
    this.vif = vif;
    this.name = name;
    this.half_period = half_period;
    this.max_waits = 1000;
    this.expect_waits = 1;
    this.verbose = 0;
    this.errors = 0;
    this.transfers = 0;
    this.lock = new(1);
    this.idle_at = '1;
    this.default_prot = 3'b001;
  endfunction

  // Let the next transfer start its setup phase in the current cycle, called on a falling edge
  function automatic void align();
    idle_at = $time;
  endfunction

  // Drive the bus idle, call once before the first transfer
  task automatic idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = default_prot;
  endtask

  function automatic void error(string text);
    errors++;
    $display("[%0t] %s ERROR: %s", $time, name, text);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: %s, stopped at %0t", name, $time));
  endfunction

  // One transfer; waits counts access-phase cycles with PREADY low
  task automatic xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                      input logic [3:0] strb, input logic [2:0] prot,
                      output obm_apb_result_t result);
    lock.get(1);
    result.rdata   = '0;
    result.slverr  = 1'b0;
    result.waits   = 0;
    result.timeout = 1'b0;

    // Setup phase, starting at once when the previous transfer just ended
    if (idle_at != $time) @(negedge vif.clk);
    result.setup_time = $time;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'hDEAD_BEEF;
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = prot;

    // Access phase until PREADY
    @(negedge vif.clk);
    vif.penable = 1'b1;
    forever begin
      #(half_period - 1);
      if (vif.pready === 1'b1) break;
      if (vif.pready !== 1'b0) error($sformatf("PREADY is %b at 0x%04h", vif.pready, addr));
      result.waits++;
      if (result.waits >= max_waits) begin
        result.timeout = 1'b1;
        break;
      end
      @(negedge vif.clk);
    end
    result.rdata  = vif.prdata;
    result.slverr = vif.pslverr;
    if (!write && !result.timeout && $isunknown(vif.prdata))
      error($sformatf("PRDATA unknown at 0x%04h", addr));
    if (!result.timeout && $isunknown(vif.pslverr))
      error($sformatf("PSLVERR unknown at 0x%04h", addr));

    // Return to idle
    @(negedge vif.clk);
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    idle_at = $time;
    transfers++;
    if (verbose)
      $display(
          "[%0t] %s %s 0x%04h %08h strb %h prot %b err %0d waits %0d",
          $time,
          name,
          write ? "W" : "R",
          addr,
          write ? wdata : result.rdata,
          strb,
          prot,
          result.slverr,
          result.waits
      );
    lock.put(1);

    if (result.timeout) error($sformatf("no PREADY after %0d cycles at 0x%04h", max_waits, addr));
    else if (expect_waits >= 0 && result.waits != expect_waits)
      error($sformatf("%0d wait states at 0x%04h, %0d expected", result.waits, addr, expect_waits));
  endtask

  // Read, checking PSLVERR against the expected value
  task automatic read(input logic [15:0] addr, output logic [31:0] data,
                      input bit expect_err = 1'b0);
    obm_apb_result_t result;
    xfer(1'b0, addr, '0, 4'h0, default_prot, result);
    data = result.rdata;
    if (result.slverr != expect_err)
      error($sformatf("read 0x%04h PSLVERR %0d, %0d expected", addr, result.slverr, expect_err));
  endtask

  // Write with full strobes and privileged access
  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input bit expect_err = 1'b0);
    write_strb(addr, data, 4'hF, default_prot, expect_err);
  endtask

  // Write with chosen strobes and protection
  task automatic write_strb(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, input logic [2:0] prot,
                            input bit expect_err = 1'b0);
    obm_apb_result_t result;
    xfer(1'b1, addr, data, strb, prot, result);
    if (result.slverr != expect_err)
      error($sformatf("write 0x%04h PSLVERR %0d, %0d expected", addr, result.slverr, expect_err));
  endtask

  // Read and compare under a mask
  task automatic check(input logic [15:0] addr, input logic [31:0] expected,
                       input logic [31:0] mask = '1, input string what = "");
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      error($sformatf(
            "%s 0x%04h reads %08h, %08h expected (mask %08h)", what, addr, data, expected, mask));
  endtask
endclass

`endif
