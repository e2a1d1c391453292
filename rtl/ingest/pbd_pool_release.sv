// Pool page release engine

module pbd_pool_release
  import pbd_pkg::*;
  import pbd_ingest_pkg::*;
#(
    parameter  int CONTEXTS        = NUM_CONTEXTS,
    localparam int CTX_INDEX_W     = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int TABLE_ADDRESS_W = CTX_INDEX_W + TABLE_INDEX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic          i_det_valid,
    output logic          o_det_ready,
    input  pool_release_t i_det,
    input  logic          i_dp_valid,
    output logic          o_dp_ready,
    input  pool_release_t i_dp,

    input logic                   i_internal_valid,
    input logic [CTX_INDEX_W-1:0] i_internal_ctx,

    input logic                        i_table_write,
    input logic  [TABLE_ADDRESS_W-1:0] i_table_address,
    input page_t                       i_table_page,

    output logic        [CTX_INDEX_W-1:0] o_active_ctx,
    input  page_index_t                   i_allocated,
    input  page_index_t                   i_written,
    input  page_index_t                   i_base,
    input  logic                          i_open,

    output logic                          o_closing_valid,
    output logic        [CTX_INDEX_W-1:0] o_closing_ctx,
    output logic                          o_base_valid,
    output page_index_t                   o_base,
    output logic                          o_close_valid,

    output logic  o_push_valid,
    output page_t o_push_page,

    output logic [1:0] o_in_flight,
    output logic       o_busy
);

  typedef enum logic [1:0] {
    IDLE,
    LOAD,
    RUN,
    DRAIN
  } state_e;

  state_e state_r, state_nxt;
  logic det_held_r, dp_held_r;
  logic det_ready_r, dp_ready_r;
  pool_release_t det_request_r, dp_request_r;
  logic [CTX_INDEX_W-1:0] ctx_r;
  logic release_all_r;
  page_index_t limit_r;
  page_index_t page_r, page_nxt;
  logic [1:0] read_valid_r;
  logic internal_valid;
  logic internal_ready;
  logic [CTX_INDEX_W-1:0] internal_ctx;
  logic take_internal, take_dp, take_det;
  page_index_t end_page;
  logic read;
  page_t table_data;

  // Queue bursts the pool ends itself
  // Each context is queued at most once, so the count is left open.
  /* verilator lint_off PINCONNECTEMPTY */
  pbd_fifo #(
      .WIDTH(CTX_INDEX_W),
      .DEPTH(CONTEXTS)
  ) u_internal (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_internal_valid),
      .o_ready(internal_ready),
      .i_data (i_internal_ctx),
      .o_valid(internal_valid),
      .i_ready(take_internal),
      .o_data (internal_ctx),
      .o_count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Hold one request per port
  assign take_internal = (state_r == IDLE) && internal_valid;
  assign take_dp = (state_r == IDLE) && !internal_valid && dp_held_r;
  assign take_det = (state_r == IDLE) && !internal_valid && !dp_held_r && det_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      det_held_r  <= 1'b0;
      dp_held_r   <= 1'b0;
      det_ready_r <= 1'b0;
      dp_ready_r  <= 1'b0;
    end else begin
      det_held_r  <= (det_held_r && !take_det) || (i_det_valid && det_ready_r);
      dp_held_r   <= (dp_held_r && !take_dp) || (i_dp_valid && dp_ready_r);
      det_ready_r <= !((det_held_r && !take_det) || (i_det_valid && det_ready_r));
      dp_ready_r  <= !((dp_held_r && !take_dp) || (i_dp_valid && dp_ready_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_det_valid && det_ready_r) begin
      det_request_r <= i_det;
    end
    if (i_dp_valid && dp_ready_r) begin
      dp_request_r <= i_dp;
    end
  end

  assign o_det_ready = det_ready_r;
  assign o_dp_ready  = dp_ready_r;

  // Walk the pages from the base up to the limit
  // A word limit stops below the page that the writer still fills. That page's table entry can
  // be written in the cycle it is read, which returns the old entry, and the writer would go on
  // writing into a free page.
  always_comb begin
    if (release_all_r) begin
      end_page = i_allocated;
    end else if (limit_r > i_written) begin
      end_page = i_written;
    end else begin
      end_page = limit_r;
    end
  end
  assign read = (state_r == RUN) && (page_r < end_page);

  always_comb begin
    state_nxt = state_r;
    page_nxt  = page_r;
    case (state_r)
      IDLE: begin
        if (take_internal || take_dp || take_det) begin
          state_nxt = LOAD;
        end
      end
      LOAD: begin
        state_nxt = i_open ? RUN : DRAIN;
        page_nxt  = i_base;
      end
      RUN: begin
        if (read) begin
          page_nxt = page_r + 1'b1;
        end else begin
          state_nxt = DRAIN;
        end
      end
      DRAIN: begin
        if (read_valid_r == '0) begin
          state_nxt = IDLE;
        end
      end
      default: state_nxt = IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= IDLE;
      read_valid_r <= '0;
    end else begin
      state_r      <= state_nxt;
      read_valid_r <= {read_valid_r[0], read};
    end
  end

  always_ff @(posedge i_clk) begin
    page_r <= page_nxt;
    if (take_internal) begin
      ctx_r         <= internal_ctx;
      release_all_r <= 1'b1;
      limit_r       <= '0;
    end else if (take_dp) begin
      ctx_r         <= CTX_INDEX_W'(dp_request_r.ctx);
      release_all_r <= dp_request_r.release_all;
      limit_r       <= dp_request_r.word_limit[WORD_COUNT_W-1:PAGE_OFFSET_W];
    end else if (take_det) begin
      ctx_r         <= CTX_INDEX_W'(det_request_r.ctx);
      release_all_r <= det_request_r.release_all;
      limit_r       <= det_request_r.word_limit[WORD_COUNT_W-1:PAGE_OFFSET_W];
    end
  end

  pbd_ram_1r1w #(
      .DEPTH(CONTEXTS * PAGE_TABLE_ENTRIES),
      .WIDTH(PAGE_W)
  ) u_table (
      .i_clk          (i_clk),
      .i_write        (i_table_write),
      .i_write_address(i_table_address),
      .i_write_data   (i_table_page),
      .i_read         (read),
      .i_read_address ({ctx_r, page_r[TABLE_INDEX_W-1:0]}),
      .o_read_data    (table_data)
  );

  assign o_active_ctx = ctx_r;
  assign o_closing_valid = (state_r == LOAD) && release_all_r && i_open;
  assign o_closing_ctx = ctx_r;
  assign o_base_valid = read;
  assign o_base = page_r + 1'b1;
  assign o_close_valid = (state_r == DRAIN) && (read_valid_r == '0) && release_all_r && i_open;
  assign o_push_valid = read_valid_r[1];
  assign o_push_page = table_data;
  assign o_in_flight = 2'(read_valid_r[0]) + 2'(read_valid_r[1]);
  assign o_busy = (state_r != IDLE) || internal_valid || det_held_r || dp_held_r;

`ifndef SYNTHESIS
  a_internal_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_internal_valid |-> internal_ready);

  a_det_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_det_valid && !det_ready_r |=> i_det_valid && $stable(
      i_det
  ))
  else $error("pbd_pool_release: detector release changed before acceptance");

  a_dp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dp_valid && !dp_ready_r |=> i_dp_valid && $stable(
      i_dp
  ))
  else $error("pbd_pool_release: datapath release changed before acceptance");
`endif

endmodule
