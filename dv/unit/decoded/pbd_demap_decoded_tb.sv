// Decoded-bit banks testbench

module pbd_demap_decoded_tb;

  import pbd_pkg::*;
  import pbd_demap_pkg::*;

  localparam int SEGMENT_N = 32;
  localparam int COUNT_W = $clog2(SEGMENT_N) + 1;
  localparam int MAX_WALKS = 256;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int WALK_OVERHEAD = 16;

  typedef logic [QM_MAX-1:0][SEGMENT_N-1:0] segment_t;

  typedef struct {
    int engine;
    int pass_number;
    int zc;
    int has_filler;
    int filler_column;
    int filler_lane;
    int qm;
    int segments;
    int column[QM_MAX];
    int lane[QM_MAX];
  } walk_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic column_valid[NUM_ENGINES];
  decoded_column_t column[NUM_ENGINES];
  logic load;
  logic [$clog2(NUM_ENGINES)-1:0] engine;
  logic bank;
  logic [2:0] qm;
  buffer_shape_t shape;
  row_position_t [QM_MAX-1:0] positions;
  logic [COUNT_W-1:0] segments;
  logic segment_valid;
  logic segment_ready;
  segment_t segment_bits;
  logic idle;

  pbd_demap_decoded dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_column_valid (column_valid),
      .i_column       (column),
      .i_load         (load),
      .i_engine       (engine),
      .i_bank         (bank),
      .i_qm           (qm),
      .i_shape        (shape),
      .i_positions    (positions),
      .i_segments     (segments),
      .o_segment_valid(segment_valid),
      .i_segment_ready(segment_ready),
      .o_segment_bits (segment_bits),
      .o_idle         (idle)
  );

  always #1 clk = ~clk;

  // Test state
  string case_path;
  int stall_percent = 0;
  int gap_percent = 0;
  int reset_walk = -1;
  int reset_after = 10;
  bit measure = 1'b0;
  int errors = 0;
  int cycle = 0;
  int walk_count = 0;
  walk_t walks[MAX_WALKS];
  logic [LANES-1:0] words[MAX_WALKS][LLR_COLUMNS];
  segment_t expected[MAX_WALKS][SEGMENT_N];
  bit written[MAX_WALKS];
  int taken = 0;
  int worst_walk = -1;
  int worst_over = -1;
  int segments_checked = 0;
  int late_loads = 0;
  int busy_walks = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $display("ERROR: watchdog expired at cycle %0d", cycle);
    $finish;
  end

  // Column of random fields, driven between columns and by the decoy passes
  function automatic decoded_column_t random_column();
    decoded_column_t value;
    value.pass = PASS_W'($urandom);
    value.zc = ZC_W'($urandom);
    value.column = COLUMN_W'($urandom);
    for (int lane = 0; lane < LANES; lane += 32) value.bits[lane+:32] = $urandom;
    return value;
  endfunction

  // Read the walks of a case
  task automatic read_case();
    int fd;
    int count;
    fd = $fopen(case_path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", case_path);
      $finish;
    end
    void'($fscanf(fd, "%d", count));
    if (count <= 0 || count > MAX_WALKS) begin
      $display("ERROR: bad walk count %0d in %s", count, case_path);
      $finish;
    end
    for (int index = 0; index < count; index++) begin
      walk_t walk;
      int fields;
      fields = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d",
          walk.engine,
          walk.pass_number,
          walk.zc,
          walk.has_filler,
          walk.filler_column,
          walk.filler_lane,
          walk.qm,
          walk.segments
      );
      for (int row = 0; row < QM_MAX; row++) begin
        fields += $fscanf(fd, "%d %d", walk.column[row], walk.lane[row]);
      end
      if (fields != 8 + 2 * QM_MAX) begin
        $display("ERROR: walk %0d of %s has %0d fields", index, case_path, fields);
        $finish;
      end
      for (int c = 0; c < LLR_COLUMNS; c++) begin
        if ($fscanf(fd, "%h", words[index][c]) != 1) begin
          $display("ERROR: walk %0d of %s lacks column %0d", index, case_path, c);
          $finish;
        end
      end
      for (int s = 0; s < walk.segments; s++) begin
        for (int row = 0; row < QM_MAX; row++) begin
          if ($fscanf(fd, "%h", expected[index][s][row]) != 1) begin
            $display("ERROR: walk %0d of %s lacks segment %0d", index, case_path, s);
            $finish;
          end
        end
      end
      walks[index] = walk;
    end
    $fclose(fd);
    walk_count = count;
    $display("read %0d walks from %s", walk_count, case_path);
  endtask

  // Send the columns of a walk's pass from its engine
  // Returns early when the reset comes. With gaps, idle cycles fall between columns.
  task automatic send_pass(int index);
    int e;
    e = walks[index].engine;
    for (int c = 0; c < LLR_COLUMNS; c++) begin
      if (gap_percent > 0) begin
        while ($urandom_range(
            99
        ) < gap_percent) begin
          @(negedge clk);
          if (!rst_n) return;
        end
      end
      column_valid[e] = 1'b1;
      column[e].pass = PASS_W'(walks[index].pass_number);
      column[e].zc = ZC_W'(walks[index].zc);
      column[e].column = COLUMN_W'(c);
      column[e].bits = words[index][c];
      @(negedge clk);
      column_valid[e] = 1'b0;
      column[e] = random_column();
      if (!rst_n) return;
    end
    written[index] = 1'b1;
  endtask

  // Pulse the load of a walk
  task automatic start_walk(int index);
    load = 1'b1;
    engine = walks[index].engine[$clog2(NUM_ENGINES)-1:0];
    bank = walks[index].pass_number[0];
    qm = 3'(walks[index].qm);
    shape.zc = ZC_W'(walks[index].zc);
    shape.has_filler = walks[index].has_filler[0];
    shape.filler_column = COLUMN_W'(walks[index].filler_column);
    shape.filler_lane = ZC_W'(walks[index].filler_lane);
    for (int row = 0; row < QM_MAX; row++) begin
      positions[row].column = COLUMN_W'(walks[index].column[row]);
      positions[row].lane   = ZC_W'(walks[index].lane[row]);
    end
    segments = COUNT_W'(walks[index].segments);
    @(negedge clk);
    load = 1'b0;
    qm = 3'($urandom);
    shape = buffer_shape_t'($urandom);
    for (int row = 0; row < QM_MAX; row++) positions[row] = row_position_t'($urandom);
    segments = COUNT_W'($urandom);
  endtask

  // Take the segments of a walk and compare every bit with the model's
  // Returns the cycles from the load to the last segment, or -1 after a reset.
  task automatic take_walk(int index, int load_cycle, output int cycles);
    int s;
    s = 0;
    cycles = -1;
    while (s < walks[index].segments) begin
      segment_ready = ($urandom_range(99) >= stall_percent);
      if (segment_valid && segment_ready) begin
        if (segment_bits !== expected[index][s]) begin
          errors++;
          $display("ERROR: walk %0d (Zc %0d, Qm %0d) segment %0d: got %h expected %h", index,
                   walks[index].zc, walks[index].qm, s, segment_bits, expected[index][s]);
        end
        segments_checked++;
        s++;
        if (s == walks[index].segments) cycles = cycle - load_cycle;
      end
      @(negedge clk);
      if (!rst_n) begin
        segment_ready = 1'b0;
        return;
      end
    end
    segment_ready = 1'b0;
    if (segment_valid) begin
      errors++;
      $display("ERROR: walk %0d offers a segment past its last", index);
    end
  endtask

  // Reset the unit in the middle of a walk
  task automatic reset_pulse();
    repeat (reset_after) @(negedge clk);
    $display("resetting at cycle %0d", cycle);
    if (idle) begin
      errors++;
      $display("ERROR: the walk had ended before the reset");
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!idle || segment_valid) begin
      errors++;
      $display("ERROR: unit not idle after the reset (idle %b, valid %b)", idle, segment_valid);
    end
  endtask

  // Pick a bank of the other engine than the next walk's that this walk does not read
  function automatic int decoy_engine(int index);
    if (index + 1 < walk_count) return 1 - walks[index+1].engine;
    return 1 - walks[index].engine;
  endfunction

  function automatic int decoy_pass(int index);
    if (decoy_engine(index) == walks[index].engine) return walks[index].pass_number + 1;
    return $urandom_range(7);
  endfunction

  // Send a pass of random bits into a bank that no pending walk reads
  task automatic send_decoy(int index);
    int e;
    int pass_number;
    e = decoy_engine(index);
    pass_number = decoy_pass(index) % 8;
    for (int c = 0; c < LLR_COLUMNS; c++) begin
      column_valid[e] = 1'b1;
      column[e] = random_column();
      column[e].pass = PASS_W'(pass_number);
      column[e].zc = ZC_W'($urandom_range(192, 2));
      column[e].column = COLUMN_W'(c);
      @(negedge clk);
      column_valid[e] = 1'b0;
      if (!rst_n) return;
    end
  endtask

  // Run every walk of the case in turn, writing the next pass while a walk runs
  task automatic run_walks();
    for (int index = 0; index < walk_count; index++) begin
      int load_cycle;
      int cycles;
      bit next_now;
      if (!written[index]) begin
        send_pass(index);
        late_loads++;
      end
      load_cycle = cycle;
      start_walk(index);
      next_now = (index + 1 < walk_count) && !written[index+1]
          && (walks[index+1].engine != walks[index].engine
          || walks[index+1].pass_number[0] != walks[index].pass_number[0]);
      if (next_now) busy_walks++;
      cycles = -1;
      fork
        take_walk(index, load_cycle, cycles);
        if (next_now) send_pass(index + 1);
        send_decoy(index);
        if (index == reset_walk) reset_pulse();
      join
      if (index == reset_walk) begin
        for (int later = 0; later < walk_count; later++) written[later] = 1'b0;
        continue;
      end
      if (cycles < 0) begin
        errors++;
        $display("ERROR: walk %0d did not finish", index);
        continue;
      end
      taken++;
      if (measure) check_cycles(index, cycles);
      repeat ($urandom_range(3)) @(negedge clk);
      if (!idle) begin
        errors++;
        $display("ERROR: unit busy after walk %0d", index);
      end
    end
  endtask

  // Hold every walk to its segments plus the overhead of set-up and first reads
  task automatic check_cycles(int index, int cycles);
    if (cycles - walks[index].segments > worst_over) begin
      worst_over = cycles - walks[index].segments;
      worst_walk = index;
    end
    $display("walk %0d: Zc %0d Qm %0d filler %0d/%0d/%0d, %0d segments in %0d cycles", index,
             walks[index].zc, walks[index].qm, walks[index].has_filler, walks[index].filler_column,
             walks[index].filler_lane, walks[index].segments, cycles);
    if (cycles > walks[index].segments + WALK_OVERHEAD) begin
      errors++;
      $display("ERROR: walk %0d took %0d cycles for %0d segments", index, cycles,
               walks[index].segments);
    end
  endtask

  initial begin
    string case_name;
    if (!$value$plusargs("cases=%s", case_path)) case_path = "cases";
    if (!$value$plusargs("case=%s", case_name)) case_name = "mixed";
    case_path = {case_path, "/", case_name, ".txt"};
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("gaps=%d", gap_percent));
    void'($value$plusargs("reset_walk=%d", reset_walk));
    void'($value$plusargs("reset_after=%d", reset_after));
    measure = $test$plusargs("measure");

    for (int e = 0; e < NUM_ENGINES; e++) column_valid[e] = 1'b0;
    load = 1'b0;
    segment_ready = 1'b0;
    read_case();
    for (int index = 0; index < walk_count; index++) written[index] = 1'b0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    run_walks();

    $display("%0d walks taken, %0d segments checked", taken, segments_checked);
    if (measure) begin
      $display("most cycles over the segments %0d (walk %0d), bound %0d", worst_over, worst_walk,
               WALK_OVERHEAD);
    end
    $display("%0d walks loaded in the cycle after their last column, %0d with both engines writing",
             late_loads, busy_walks);
    if (segments_checked == 0 || late_loads == 0 || busy_walks == 0) begin
      errors++;
      $display("ERROR: a walk kind of the case was never run");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
