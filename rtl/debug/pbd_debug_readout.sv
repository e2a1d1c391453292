// Debug state readout

module pbd_debug_readout
  import pbd_pkg::*;
  import pbd_debug_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Selected object
    input  logic [              2:0] i_object,
    input  ctx_t                     i_index,
    output logic [READ_OBJECT_W-1:0] o_data,

    // Snooped state, the context copy keeps only the fields of its layout
    input logic                           i_burst_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_t                         i_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           i_context_release_valid,
    input ctx_t                           i_context_release,
    input time_t                          i_stream_time          [NUM_CARRIERS],
    input logic           [     PAGE_W:0] i_pages_in_use,
    input logic                           i_llr_grant_valid,
    input llr_grant_t                     i_llr_grant,
    input logic                           i_llr_abort_valid,
    input ctx_t                           i_llr_abort,
    input logic                           i_llr_release_valid    [ NUM_ENGINES],
    input llrbuf_t                        i_llr_release_buffer   [ NUM_ENGINES],
    input logic                           i_job_valid,
    input logic                           i_engine_job_valid     [ NUM_ENGINES],
    input engine_job_t                    i_engine_job           [ NUM_ENGINES],
    input logic                           i_result_valid         [ NUM_ENGINES],
    input engine_result_t                 i_result               [ NUM_ENGINES],
    input logic                           i_paybuf_release_valid,
    input paybuf_t                        i_paybuf_release,
    input logic           [NUM_UNITS-1:0] i_unit_idle,
    input logic           [          7:0] i_unit_state           [   NUM_UNITS],

    // State brought out by the units
    input logic [                5:0] i_timeplan_carrier,
    input logic [                3:0] i_ingest_carrier  [   NUM_CARRIERS],
    input logic [                7:0] i_context_pages,
    input logic [NUM_LLR_BUFFERS-1:0] i_queue_valid,
    input ctx_t                       i_queue_ctx       [NUM_LLR_BUFFERS]
);

  localparam int CONTEXT_W = 178;
  localparam int QUEUE_W = 5;

  typedef struct packed {
    logic valid;
    ctx_t owner;
  } owner_t;

  logic [NUM_CONTEXTS-1:0] context_valid_r;
  logic [CONTEXT_W-1:0] context_write;
  logic [CONTEXT_W-1:0] context_read;
  owner_t llr_owner_r[NUM_LLR_BUFFERS];
  owner_t paybuf_owner_r[NUM_PAYLOAD_BUFFERS];
  logic [QUEUE_W-1:0] queue_count_r;
  logic [QUEUE_W-1:0] queue_count_nxt;
  ctx_t engine_ctx_r[NUM_ENGINES];
  paybuf_t engine_paybuf_r[NUM_ENGINES];
  logic [ITER_W-1:0] engine_iterations_r[NUM_ENGINES];
  logic [2:0] object_r[2];
  ctx_t index_r[2];
  logic [READ_OBJECT_W-1:0] data_r;

  // Keep each burst context as accepted
  assign context_write = {
    i_burst.code.e_bits,
    14'(i_burst.code.kprime),
    i_burst.code.zc,
    i_burst.end_time,
    i_burst.start_time,
    i_burst.rate_index,
    i_burst.modulation,
    i_burst.rate_k,
    i_burst.desc_index,
    i_burst.tag,
    i_burst.seq_number,
    i_burst.carrier
  };

  pbd_ram_1r1w #(
      .DEPTH       (NUM_CONTEXTS),
      .WIDTH       (CONTEXT_W),
      .READ_LATENCY(2)
  ) u_contexts (
      .i_clk          (i_clk),
      .i_write        (i_burst_valid),
      .i_write_address(i_burst.ctx),
      .i_write_data   (context_write),
      .i_read         (1'b1),
      .i_read_address (i_index),
      .o_read_data    (context_read)
  );

  // Follow context use, buffer owners and the job queue from their handshakes
  always_comb begin
    queue_count_nxt = queue_count_r + QUEUE_W'(i_job_valid);
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      queue_count_nxt = queue_count_nxt - QUEUE_W'(i_engine_job_valid[engine]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      context_valid_r <= '0;
      queue_count_r   <= '0;
      for (int buffer = 0; buffer < NUM_LLR_BUFFERS; buffer++) llr_owner_r[buffer] <= '0;
      for (int buffer = 0; buffer < NUM_PAYLOAD_BUFFERS; buffer++) paybuf_owner_r[buffer] <= '0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        engine_ctx_r[engine] <= '0;
        engine_paybuf_r[engine] <= '0;
        engine_iterations_r[engine] <= '0;
      end
    end else begin
      if (i_context_release_valid) context_valid_r[i_context_release] <= 1'b0;
      if (i_burst_valid) context_valid_r[i_burst.ctx] <= 1'b1;
      queue_count_r <= queue_count_nxt;

      // LLR buffers from grant to engine release or abort
      for (int buffer = 0; buffer < NUM_LLR_BUFFERS; buffer++) begin
        if (i_llr_abort_valid && llr_owner_r[buffer].valid &&
            llr_owner_r[buffer].owner == i_llr_abort) begin
          llr_owner_r[buffer].valid <= 1'b0;
        end
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          if (i_llr_release_valid[engine] && i_llr_release_buffer[engine] == LLRBUF_W'(buffer)) begin
            llr_owner_r[buffer].valid <= 1'b0;
          end
        end
      end
      if (i_llr_grant_valid)
        llr_owner_r[i_llr_grant.buffer] <= '{valid: 1'b1, owner: i_llr_grant.ctx};

      // Payload buffers from dispatch to release, engines from job to result
      if (i_paybuf_release_valid) paybuf_owner_r[i_paybuf_release].valid <= 1'b0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (i_engine_job_valid[engine]) begin
          paybuf_owner_r[i_engine_job[engine].payload_buffer] <= '{
              valid: 1'b1,
              owner: i_engine_job[engine].ctx
          };
          engine_ctx_r[engine] <= i_engine_job[engine].ctx;
          engine_paybuf_r[engine] <= i_engine_job[engine].payload_buffer;
        end
        if (i_result_valid[engine]) engine_iterations_r[engine] <= i_result[engine].iterations;
      end
    end
  end

  // Follow the RAM latency with the selection
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      object_r[0] <= '0;
      object_r[1] <= '0;
      index_r[0]  <= '0;
      index_r[1]  <= '0;
    end else begin
      object_r[0] <= i_object;
      object_r[1] <= object_r[0];
      index_r[0]  <= i_index;
      index_r[1]  <= index_r[0];
    end
  end

  // Lay out the selected object
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r <= '0;
    end else begin
      data_r <= '0;
      case (32'(object_r[1]))
        OBJECT_CONTEXT: begin
          // A context not in use reads as zero, as after reset
          if (context_valid_r[index_r[1]]) data_r[CONTEXT_W:0] <= {context_read, 1'b1};
        end
        OBJECT_CARRIER: begin
          data_r[5:0] <= i_timeplan_carrier;
          data_r[9:6] <= i_ingest_carrier[index_r[1][CARRIER_W-1:0]];
          data_r[127:64] <= i_stream_time[index_r[1][CARRIER_W-1:0]];
        end
        OBJECT_POOL: begin
          data_r[7:0]   <= 8'(i_pages_in_use);
          data_r[15:8]  <= 8'(NUM_PAGES) - 8'(i_pages_in_use);
          data_r[23:16] <= i_context_pages;
        end
        OBJECT_BUFFERS: begin
          for (int buffer = 0; buffer < NUM_LLR_BUFFERS; buffer++) begin
            data_r[8*buffer+:6] <= {llr_owner_r[buffer].owner, llr_owner_r[buffer].valid};
          end
          for (int buffer = 0; buffer < NUM_PAYLOAD_BUFFERS; buffer++) begin
            data_r[128+8*buffer+:6] <= {paybuf_owner_r[buffer].owner, paybuf_owner_r[buffer].valid};
          end
        end
        OBJECT_QUEUE: begin
          data_r[QUEUE_W-1:0] <= queue_count_r;
          for (int slot = 0; slot < NUM_LLR_BUFFERS; slot++) begin
            if (i_queue_valid[slot]) data_r[8+8*slot+:8] <= {3'b100, i_queue_ctx[slot]};
          end
        end
        OBJECT_UNITS: begin
          data_r[NUM_UNITS-1:0] <= i_unit_idle;
          for (int unit = 0; unit < NUM_UNITS; unit++) begin
            data_r[NUM_UNITS+8*unit+:8] <= i_unit_state[unit];
          end
        end
        OBJECT_ENGINE: begin
          for (int engine = 0; engine < NUM_ENGINES; engine++) begin
            if (index_r[1] == CTX_W'(engine)) begin
              data_r[0] <= !i_unit_idle[11+engine];
              data_r[5:1] <= engine_ctx_r[engine];
              data_r[8:6] <= engine_paybuf_r[engine];
              data_r[12:9] <= engine_iterations_r[engine];
              data_r[15:13] <= i_unit_state[11+engine][2:0];
            end
          end
        end
        default: ;
      endcase
    end
  end

  assign o_data = data_r;

`ifndef SYNTHESIS
  a_owners_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      context_valid_r
  ) && !$isunknown(
      queue_count_r
  ));
`endif

endmodule
