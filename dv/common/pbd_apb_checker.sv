// APB transfer checker

module pbd_apb_checker
  import pbd_apb_tb_pkg::*;
#(
    parameter longint FIRST_IDLE_CYCLE = 0,
    parameter bit CHECK_IDLE_ERROR = 1'b1,
    parameter bit CHECK_DEBUG_WRITE = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input longint i_cycle,
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [15:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [3:0] i_pstrb,
    input logic i_pready,
    input logic i_pslverr,
    input logic [15:0] i_debug_address,
    input logic [31:0] i_debug_write_data,
    input logic [3:0] i_debug_strobe,
    input logic i_debug_write,
    input logic i_transfer_defined,
    output logic [15:0] o_transfer_address,
    output int o_errors,
    output longint o_transfers_checked,
    output longint o_window_transfers_checked,
    output longint o_debug_writes_seen
);

  longint setup_cycle = -1;
  longint completing_cycle = -1;
  bit transfer_open = 1'b0;
  bit transfer_write = 1'b0;
  logic [15:0] transfer_address = '0;
  logic [31:0] transfer_data = '0;
  logic [3:0] transfer_strobe = '0;
  int errors = 0;
  longint transfers_checked = 0;
  longint window_transfers_checked = 0;
  longint debug_writes_seen = 0;

  assign o_transfer_address = transfer_address;
  assign o_errors = errors;
  assign o_transfers_checked = transfers_checked;
  assign o_window_transfers_checked = window_transfers_checked;
  assign o_debug_writes_seen = debug_writes_seen;

  function automatic void fail(input string message);
    $display("ERROR: %s (cycle %0d)", message, i_cycle);
    errors++;
  endfunction

  // Check every transfer against the specified wait states, cycle by cycle. The cycle that ends
  // at the first edge with reset high is still a reset cycle for pready.
  bit reset_cycle = 1'b1;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      transfer_open = 1'b0;
      reset_cycle   = 1'b1;
    end else begin
      bit write_expected;
      write_expected = 1'b0;
      if (transfer_open && i_cycle < completing_cycle) begin
        if (i_pready) fail($sformatf("pready high in wait state %0d", i_cycle - setup_cycle));
        if (i_pslverr) fail("pslverr high in a wait state");
      end else if (transfer_open && i_cycle == completing_cycle) begin
        if (!i_pready) begin
          fail($sformatf("pready low %0d cycles after the setup phase", i_cycle - setup_cycle));
        end
        write_expected = transfer_write && in_window(transfer_address) && i_transfer_defined;
        transfer_open  = 1'b0;
        transfers_checked++;
        if (in_window(transfer_address)) window_transfers_checked++;
      end else if (i_cycle >= FIRST_IDLE_CYCLE && !reset_cycle) begin
        if (!i_pready) fail("pready low outside a transfer");
        if (CHECK_IDLE_ERROR && i_pslverr) fail("pslverr high outside a completing cycle");
      end

      // A window write reaches the debug unit in its completing cycle and at no other time
      if (CHECK_DEBUG_WRITE) begin
        if (i_debug_write !== write_expected) begin
          fail($sformatf("o_debug_write %b, expected %b", i_debug_write, write_expected));
        end else if (i_debug_write) begin
          debug_writes_seen++;
          if (i_debug_address !== transfer_address || i_debug_write_data !== transfer_data ||
              i_debug_strobe !== transfer_strobe) begin
            fail($sformatf(
                 "debug write %h = %h/%b, the transfer was %h = %h/%b",
                 i_debug_address,
                 i_debug_write_data,
                 i_debug_strobe,
                 transfer_address,
                 transfer_data,
                 transfer_strobe
                 ));
          end
        end
      end

      if (i_psel && !i_penable) begin
        if (transfer_open) fail("setup phase before the previous transfer completed");
        transfer_open = 1'b1;
        transfer_write = i_pwrite;
        transfer_address = i_paddr;
        transfer_data = i_pwdata;
        transfer_strobe = i_pstrb;
        setup_cycle = i_cycle;
        completing_cycle = i_cycle + (in_window(i_paddr) ? WINDOW_WAIT_STATES + 1 : 1);
      end
      reset_cycle = 1'b0;
    end
  end

endmodule
