// Single-port RAM wrapper

module pbd_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter int READ_LATENCY = 2,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_address,
    input  logic [ WIDTH-1:0] i_write_data,
    output logic [ WIDTH-1:0] o_read_data
);

`ifdef PBD_ASAP7_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH > 4096);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  logic [WIDTH-1:0] read_data_r;

  // Map large arrays to macros for synthesis
  if (USE_MACROS) begin : g_macros
    pbd_ram_sp_asap7 #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macros (
        .i_clk       (i_clk),
        .i_enable    (i_enable),
        .i_write     (i_write),
        .i_address   (i_address),
        .i_write_data(i_write_data),
        .o_read_data (read_data_r)
    );
  end else begin : g_array
    logic [WIDTH-1:0] memory_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        if (i_write) begin
          memory_r[i_address] <= i_write_data;
        end else begin
          read_data_r <= memory_r[i_address];
        end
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
    else $fatal(1, "pbd_ram_sp: READ_LATENCY must be 1 or 2");
  end

  a_address_in_range :
  assert property (@(posedge i_clk) i_enable |-> 32'(i_address) < DEPTH);
`endif

endmodule
