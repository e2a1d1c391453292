// Full register slice

module pbd_skid #(
    parameter int DATA_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Producer side
    input  logic              i_valid,
    output logic              o_ready,
    input  logic [DATA_W-1:0] i_data,

    // Consumer side
    output logic              o_valid,
    input  logic              i_ready,
    output logic [DATA_W-1:0] o_data
);

  logic valid_r, valid_nxt;
  logic [DATA_W-1:0] data_r;
  logic spare_valid_r, spare_valid_nxt;
  logic [DATA_W-1:0] spare_data_r;
  logic ready_r;
  logic accept;
  logic output_free;

  // Ready is low in reset and while the spare register holds a beat
  assign o_ready = ready_r;
  assign o_valid = valid_r;
  assign o_data = data_r;
  assign accept = i_valid && o_ready;
  assign output_free = !valid_r || i_ready;

  // Move the spare forward first, then take the input
  always_comb begin
    valid_nxt = valid_r;
    spare_valid_nxt = spare_valid_r;
    if (output_free) begin
      valid_nxt = spare_valid_r || accept;
      spare_valid_nxt = 1'b0;
    end else if (accept) begin
      spare_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      spare_valid_r <= 1'b0;
      ready_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      spare_valid_r <= spare_valid_nxt;
      ready_r <= !spare_valid_nxt;
    end
  end

  // Load the data registers
  always_ff @(posedge i_clk) begin
    if (output_free) begin
      if (spare_valid_r) data_r <= spare_data_r;
      else if (accept) data_r <= i_data;
    end
    if (accept && !output_free) spare_data_r <= i_data;
  end

`ifndef SYNTHESIS
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("pbd_skid: output beat withdrawn or changed before acceptance");

  a_spare_behind_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> valid_r);

  a_ready_falls_only_on_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_ready
  ) && $past(
      i_rst_n
  ) |-> $past(
      i_valid && o_valid && !i_ready
  ))
  else $error("pbd_skid: ready fell without a stalled output");

  a_no_bubble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && o_ready && (!o_valid || i_ready) |=> o_valid)
  else $error("pbd_skid: accepted beat not presented in the next cycle");

  a_spare_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r && i_ready |=> o_ready)
  else $error("pbd_skid: ready not restored after the stall ended");

  a_ready_follows_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_ready == !spare_valid_r)
  else $error("pbd_skid: ready does not match the spare register");

  a_quiet_after_reset_edge :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_ready && !o_valid)
  else $error("pbd_skid: ready or valid high after a reset edge");
`endif

endmodule
