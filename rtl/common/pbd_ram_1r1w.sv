// One-read one-write RAM wrapper

module pbd_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    parameter int READ_LATENCY = 2,
    parameter bit FORCE_MACROS = 1'b0,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_write_address,
    input  logic [ WIDTH-1:0] i_write_data,
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_read_address,
    output logic [ WIDTH-1:0] o_read_data
);

`ifdef PBD_ASAP7_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit USE_MACROS = MACRO_BUILD && (FORCE_MACROS || (DEPTH * WIDTH > 4096));

  logic [WIDTH-1:0] read_data_r;

  // Map large arrays to macros for synthesis
  if (USE_MACROS) begin : g_macros
    pbd_ram_1r1w_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macros (
        .i_clk          (i_clk),
        .i_write        (i_write),
        .i_write_address(i_write_address),
        .i_write_data   (i_write_data),
        .i_read         (i_read),
        .i_read_address (i_read_address),
        .o_read_data    (read_data_r)
    );
  end else begin : g_array
    logic [WIDTH-1:0] memory_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_write) begin
        memory_r[i_write_address] <= i_write_data;
      end
    end

    // Read port returns the old word on a same-address write
    always_ff @(posedge i_clk) begin
      if (i_read) begin
        read_data_r <= memory_r[i_read_address];
      end
    end
  end

  // Register the output when asked to
  if (READ_LATENCY == 2) begin : g_output_register
    logic [WIDTH-1:0] output_r;

    always_ff @(posedge i_clk) begin
      output_r <= read_data_r;
    end

    assign o_read_data = output_r;
  end else begin : g_direct
    assign o_read_data = read_data_r;
  end

`ifndef SYNTHESIS
  initial begin
    assert (READ_LATENCY == 1 || READ_LATENCY == 2)
    else $fatal(1, "pbd_ram_1r1w: READ_LATENCY must be 1 or 2");
  end

  a_write_in_range :
  assert property (@(posedge i_clk) i_write |-> 32'(i_write_address) < DEPTH);

  a_read_in_range :
  assert property (@(posedge i_clk) i_read |-> 32'(i_read_address) < DEPTH);
`endif

endmodule
