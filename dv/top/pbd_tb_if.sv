// Testbench link interfaces

interface pbd_tb_apb_if (
    input logic clk,
    input logic rst_n,
    input logic reset_cycle
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;

  // Check the requester: no setup phase while the link is held in reset
  property p_request_outside_reset;
    @(posedge clk) reset_cycle && !rst_n |-> !psel;
  endproperty
  assert property (p_request_outside_reset)
  else begin
    $display("ERROR: testbench psel high in reset at %0t", $time);
    $fatal(1);
  end

  // Check that pready is low only in wait states and reset cycles, and pslverr only in a
  // completing cycle
  property p_ready_outside_access;
    @(posedge clk) disable iff (!rst_n) !reset_cycle && !(psel && penable) |-> pready;
  endproperty
  assert property (p_ready_outside_access)
  else begin
    $display("ERROR: pready low outside an access phase at %0t", $time);
    $fatal(1);
  end

  property p_error_when_completing;
    @(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready;
  endproperty
  assert property (p_error_when_completing)
  else begin
    $display("ERROR: pslverr high outside a completing cycle at %0t", $time);
    $fatal(1);
  end
endinterface

interface pbd_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  logic         awvalid;
  logic         awready;
  logic [  3:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic [  3:0] arid;
  logic [ 63:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         rvalid;
  logic         rready;
  logic [  3:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;

  // Check the master side: valid holds and payload is stable until accepted
  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty
  assert property (p_hold(awvalid, awready, {awid, awaddr, awlen, awsize, awburst}))
  else begin
    $display("ERROR: AW changed before awready at %0t", $time);
    $fatal(1);
  end
  assert property (p_hold(wvalid, wready, {wdata, wstrb, wlast}))
  else begin
    $display("ERROR: W changed before wready at %0t", $time);
    $fatal(1);
  end
  assert property (p_hold(arvalid, arready, {arid, araddr, arlen, arsize, arburst}))
  else begin
    $display("ERROR: AR changed before arready at %0t", $time);
    $fatal(1);
  end
endinterface

interface pbd_tb_sample_if (
    input logic clk,
    input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [23:0] tdata;
  logic [ 2:0] tid;
  logic [16:0] tuser;
endinterface

interface pbd_tb_payload_if (
    input logic clk,
    input logic rst_n
);
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic [ 2:0] tid;
  logic [31:0] tuser;

  property p_hold;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        {tdata, tkeep, tlast, tid, tuser}
    );
  endproperty
  assert property (p_hold)
  else begin
    $display("ERROR: payload beat changed before tready at %0t", $time);
    $fatal(1);
  end
endinterface
