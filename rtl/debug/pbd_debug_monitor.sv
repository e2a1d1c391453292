// One debug monitor

module pbd_debug_monitor
  import pbd_pkg::*;
  import pbd_debug_pkg::*;
#(
    parameter int BEATS = MON_BEATS,
    parameter logic [BEATS-1:0][2:0] BEAT_SOURCE = '0
) (
    input logic i_clk,
    input logic i_rst_n,

    input monitor_config_t i_config,
    input monitor_beat_t   i_beat      [BEATS],
    input logic            i_clear_hits,

    output logic        o_hit,
    output logic        o_stop,
    output logic [31:0] o_hits
);

  logic [BEATS-1:0] hit;
  logic [31:0] hits_r;
  logic [$clog2(BEATS+1)-1:0] hit_count;

  // Compare every beat of the chosen source
  always_comb begin
    hit_count = '0;
    for (int beat = 0; beat < BEATS; beat++) begin
      logic metric_match;
      case (i_config.metric_mode)
        METRIC_AT_LEAST: metric_match = i_beat[beat].metric >= i_config.threshold;
        METRIC_BELOW: metric_match = i_beat[beat].metric < i_config.threshold;
        default: metric_match = 1'b1;
      endcase
      hit[beat] = i_config.enable && i_beat[beat].valid && BEAT_SOURCE[beat] == i_config.source &&
          ((i_beat[beat].carrier ^ i_config.carrier) & i_config.carrier_mask) == '0 &&
          ((i_beat[beat].tag ^ i_config.tag) & i_config.tag_mask) == '0 &&
          ((i_beat[beat].status ^ i_config.status) & i_config.status_mask) == '0 &&
          metric_match;
      hit_count = hit_count + $bits(hit_count)'(hit[beat]);
    end
  end

  // Count hits, a write clears
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hits_r <= '0;
    end else if (i_clear_hits) begin
      hits_r <= '0;
    end else begin
      hits_r <= hits_r + 32'(hit_count);
    end
  end

  assign o_hit  = |hit;
  assign o_stop = |hit && i_config.stop;
  assign o_hits = hits_r;

`ifndef SYNTHESIS
  a_hit_needs_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit |-> i_config.enable);
`endif

endmodule
