// Parity check of the final hard decisions

module pbd_ldpc_check
  import pbd_pkg::*;
  import pbd_ldpc_pkg::*;
#(
    parameter int LANES  = pbd_pkg::LANES,
    parameter int CHUNKS = CHECK_CHUNKS
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_flush,
    input  logic [       ZC_W-1:0]              i_zc,
    input  logic [      LANES-1:0]              i_lane_mask,
    input  logic                                i_write_next,
    input  logic [   COLUMN_W-1:0]              i_write_column_next,
    input  logic [      LANES-1:0]              i_write_hard,
    input  logic [BG2_COLUMNS-1:0][SHIFT_W-1:0] i_domain,
    input  logic                                i_record,
    input  logic [   COLUMN_W-1:0]              i_record_column,
    input  logic [    SHIFT_W-1:0]              i_record_shift,
    input  logic [ POSITION_W-1:0]              i_record_position,
    input  logic                                i_record_last,
    input  logic                                i_begin,
    output logic                                o_done,
    output logic                                o_done_next,
    output logic                                o_pass
);

  localparam int PORTS = 4;
  localparam int PORT_W = $clog2(PORTS);
  localparam int CHUNK_W = $clog2(CHUNKS);
  localparam int STAGES = 5;
  localparam int GROUP_LANES = 16;
  localparam int GROUPS = LANES / GROUP_LANES;

  // Reject lanes that no group would cover
  if (LANES % GROUP_LANES != 0) begin : g_lanes_not_grouped
    $error("pbd_ldpc_check: LANES (%0d) must be a multiple of %0d", LANES, GROUP_LANES);
  end

  // Circulants of the last iteration in issue order, four to a chunk and each row starting a
  // new chunk
  logic [CHUNKS-1:0][PORTS-1:0][COLUMN_W-1:0] entry_column_r;
  logic [CHUNKS-1:0][PORTS-1:0][SHIFT_W-1:0] entry_shift_r;
  logic [CHUNKS-1:0][PORTS-1:0] entry_valid_r;
  logic [CHUNKS-1:0] chunk_first_r;
  logic [CHUNKS-1:0] chunk_end_r;
  logic [CHUNK_W-1:0] row_chunk_r;
  logic [CHUNK_W-1:0] record_chunk;
  logic [PORT_W-1:0] record_port;
  logic [CHUNK_W:0] record_chunks_r;

  // Walk over the recorded chunks
  logic running_r;
  logic [CHUNK_W-1:0] walk_chunk_r;
  logic walk_final;

  // Read pipeline, stage 1 is the hard-decision read
  logic [STAGES:1][PORTS-1:0] valid_r;
  logic [STAGES:1] first_r;
  logic [STAGES:1] row_end_r;
  logic [STAGES:1] final_r;
  logic [PORTS-1:0][COLUMN_W-1:0] column_r;
  logic [PORTS-1:0][SHIFT_W-1:0] shift_r;
  logic [PORTS-1:0][SHIFT_W:0] difference_r;
  logic [PORTS-1:0][SHIFT_W-1:0] delta_r;
  logic [PORTS-1:0][ZC_W-1:0] boundary_r;
  logic [PORTS-1:0][LANES-1:0] hard_read;
  logic [PORTS-1:0][LANES-1:0] rotated;

  // Row parity and verdict
  logic [LANES-1:0] parity_r;
  logic [LANES-1:0] parity_nxt;
  logic check_r;
  logic check_final_r;
  logic [LANES-1:0] check_parity_r;
  logic verdict_r;
  logic verdict_final_r;
  logic [GROUPS-1:0] odd_groups_r;
  logic done_r;
  logic done_nxt;
  logic pass_r;

  // Hard-decision writes, one registered copy per memory
  logic [PORTS-1:0] write_r;
  logic [PORTS-1:0][COLUMN_W-1:0] write_column_r;

  // Record the circulants as the last iteration issues them
  assign record_chunk = row_chunk_r + CHUNK_W'(i_record_position[POSITION_W-1:PORT_W]);
  assign record_port  = i_record_position[PORT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_chunk_r <= '0;
      record_chunks_r <= '0;
    end else if (i_record && i_record_last) begin
      row_chunk_r <= record_chunk + 1'b1;
      record_chunks_r <= {1'b0, record_chunk} + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_record) begin
      entry_column_r[record_chunk][record_port] <= i_record_column;
      entry_shift_r[record_chunk][record_port] <= i_record_shift;
      chunk_end_r[record_chunk] <= i_record_last;
      if (record_port == '0) begin
        entry_valid_r[record_chunk] <= PORTS'(1);
        chunk_first_r[record_chunk] <= i_record_position == '0;
      end else begin
        entry_valid_r[record_chunk][record_port] <= 1'b1;
      end
    end
  end

  // Step through the chunks once every update has been written
  assign walk_final = {1'b0, walk_chunk_r} + 1'b1 == record_chunks_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      running_r <= 1'b0;
      walk_chunk_r <= '0;
    end else if (i_begin) begin
      running_r <= 1'b1;
      walk_chunk_r <= '0;
    end else if (running_r) begin
      if (walk_final) begin
        running_r <= 1'b0;
      end
      walk_chunk_r <= walk_chunk_r + 1'b1;
    end
  end

  // Look up the circulants of the chunk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r   <= '0;
      row_end_r <= '0;
      final_r   <= '0;
    end else begin
      valid_r[1]   <= running_r ? entry_valid_r[walk_chunk_r] : '0;
      row_end_r[1] <= running_r && chunk_end_r[walk_chunk_r];
      final_r[1]   <= running_r && walk_final;
      for (int stage = 2; stage <= STAGES; stage++) begin
        valid_r[stage]   <= valid_r[stage-1];
        row_end_r[stage] <= row_end_r[stage-1];
        final_r[stage]   <= final_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    first_r[1] <= chunk_first_r[walk_chunk_r];
    for (int stage = 2; stage <= STAGES; stage++) begin
      first_r[stage] <= first_r[stage-1];
    end
    column_r <= entry_column_r[walk_chunk_r];
    shift_r  <= entry_shift_r[walk_chunk_r];
  end

  // Read the hard decisions and work out each rotation from the stored column's shift.
  // Each memory registers its own copy of the write enable and column from the values of
  // the next cycle, so that no gate drives the write pins of every tile. The copies are
  // kept apart in synthesis.
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_r[port] <= 1'b0;
      end else begin
        write_r[port] <= i_write_next;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      write_column_r[port] <= i_write_column_next;
    end

    pbd_ram_1r1w #(
        .DEPTH       (BG2_COLUMNS),
        .WIDTH       (LANES),
        .READ_LATENCY(2),
        .FORCE_MACROS(1'b1)
    ) u_hard_memory (
        .i_clk          (i_clk),
        .i_write        (write_r[port]),
        .i_write_address(write_column_r[port]),
        .i_write_data   (i_write_hard),
        .i_read         (valid_r[1][port]),
        .i_read_address (column_r[port]),
        .o_read_data    (hard_read[port])
    );

    always_ff @(posedge i_clk) begin
      difference_r[port] <= {1'b0, shift_r[port]} - {1'b0, i_domain[column_r[port]]};
    end

    rotation_t rotation;

    assign rotation = shift_rotation($signed(difference_r[port]), i_zc);

    always_ff @(posedge i_clk) begin
      delta_r[port] <= rotation.delta;
      boundary_r[port] <= rotation.boundary;
    end

    pbd_ldpc_shifter #(
        .LANES(LANES),
        .WIDTH(1)
    ) u_shifter (
        .i_clk      (i_clk),
        .i_data     (hard_read[port]),
        .i_shift    (delta_r[port]),
        .i_boundary (boundary_r[port]),
        .i_lane_mask(i_lane_mask),
        .o_data     (rotated[port])
    );
  end

  // Accumulate each row's parity over its chunks
  always_comb begin
    parity_nxt = first_r[STAGES] ? '0 : parity_r;
    for (int port = 0; port < PORTS; port++) begin
      if (valid_r[STAGES][port]) begin
        parity_nxt = parity_nxt ^ rotated[port];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (|valid_r[STAGES]) begin
      parity_r <= parity_nxt;
    end
    check_parity_r <= parity_nxt;
  end

  // Reduce each group of lanes, then decide
  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      odd_groups_r[group] <= |check_parity_r[group*GROUP_LANES+:GROUP_LANES];
    end
    verdict_final_r <= check_final_r;
  end

  // Give the decoder the end of the check a cycle early as well
  assign done_nxt = !i_flush && verdict_r && ((|odd_groups_r) || verdict_final_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      check_r <= 1'b0;
      check_final_r <= 1'b0;
      verdict_r <= 1'b0;
      pass_r <= 1'b0;
    end else begin
      check_r <= row_end_r[STAGES];
      check_final_r <= final_r[STAGES];
      verdict_r <= check_r;
      pass_r <= !(|odd_groups_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= done_nxt;
    end
  end

  assign o_done = done_r;
  assign o_done_next = done_nxt;
  assign o_pass = pass_r;

`ifndef SYNTHESIS
  // Every update is written before the check begins, and nothing is written during it
  a_no_write_while_checking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (running_r || (|valid_r)) |-> !(|write_r));

  a_begin_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_begin |-> !running_r && record_chunks_r != '0);

  a_record_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_record |-> 32'(row_chunk_r) + 32'(i_record_position) / PORTS < CHUNKS
      && 32'(i_record_position) < MAX_DEGREE);

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done || i_flush);
`endif

endmodule
