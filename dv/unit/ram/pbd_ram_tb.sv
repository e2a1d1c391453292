// RAM wrapper testbench

module pbd_ram_tb;

  localparam int SP_DEPTH = 2048;
  localparam int SP_WIDTH = 96;
  localparam int WIDE_DEPTH = 100;
  localparam int WIDE_WIDTH = 1152;
  localparam int RF_DEPTH = 52;
  localparam int RF_WIDTH = 200;
  localparam int OPERATIONS = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Single-port, narrow and deep
  logic sp_enable;
  logic sp_write;
  logic [$clog2(SP_DEPTH)-1:0] sp_address;
  logic [SP_WIDTH-1:0] sp_write_data;
  logic [SP_WIDTH-1:0] sp_read_data;
  logic [SP_WIDTH-1:0] sp_model[SP_DEPTH];

  pbd_ram_sp #(
      .DEPTH(SP_DEPTH),
      .WIDTH(SP_WIDTH)
  ) u_sp (
      .i_clk       (clk),
      .i_enable    (sp_enable),
      .i_write     (sp_write),
      .i_address   (sp_address),
      .i_write_data(sp_write_data),
      .o_read_data (sp_read_data)
  );

  // Single-port, wide
  logic wide_enable;
  logic wide_write;
  logic [$clog2(WIDE_DEPTH)-1:0] wide_address;
  logic [WIDE_WIDTH-1:0] wide_write_data;
  logic [WIDE_WIDTH-1:0] wide_read_data;
  logic [WIDE_WIDTH-1:0] wide_model[WIDE_DEPTH];

  pbd_ram_sp #(
      .DEPTH(WIDE_DEPTH),
      .WIDTH(WIDE_WIDTH),
      .READ_LATENCY(1)
  ) u_wide (
      .i_clk       (clk),
      .i_enable    (wide_enable),
      .i_write     (wide_write),
      .i_address   (wide_address),
      .i_write_data(wide_write_data),
      .o_read_data (wide_read_data)
  );

  // One read, one write
  logic rf_write;
  logic [$clog2(RF_DEPTH)-1:0] rf_write_address;
  logic [RF_WIDTH-1:0] rf_write_data;
  logic rf_read;
  logic [$clog2(RF_DEPTH)-1:0] rf_read_address;
  logic [RF_WIDTH-1:0] rf_read_data;
  logic [RF_WIDTH-1:0] rf_model[RF_DEPTH];

  pbd_ram_1r1w #(
      .DEPTH(RF_DEPTH),
      .WIDTH(RF_WIDTH)
  ) u_rf (
      .i_clk          (clk),
      .i_write        (rf_write),
      .i_write_address(rf_write_address),
      .i_write_data   (rf_write_data),
      .i_read         (rf_read),
      .i_read_address (rf_read_address),
      .o_read_data    (rf_read_data)
  );

  function automatic logic [WIDE_WIDTH-1:0] random_word();
    logic [WIDE_WIDTH-1:0] word;
    for (int part = 0; part < WIDE_WIDTH / 32; part++) begin
      word[part*32+:32] = $urandom;
    end
    return word;
  endfunction

  int errors = 0;
  int checks = 0;

  logic [SP_WIDTH-1:0] sp_expected[$];
  logic [WIDE_WIDTH-1:0] wide_expected[$];
  logic [RF_WIDTH-1:0] rf_expected[$];
  int sp_due[$];
  int wide_due[$];
  int rf_due[$];
  int cycle = 0;

  // Drive random operations and compare against the arrays
  initial begin
    for (int index = 0; index < SP_DEPTH; index++) sp_model[index] = '0;
    for (int index = 0; index < WIDE_DEPTH; index++) wide_model[index] = '0;
    for (int index = 0; index < RF_DEPTH; index++) rf_model[index] = '0;
    sp_enable = 1'b1;
    sp_write = 1'b1;
    wide_enable = 1'b1;
    wide_write = 1'b1;
    rf_write = 1'b1;
    rf_read = 1'b0;

    // Initialize every word
    // Drive inputs only after a falling edge, because a change in the rising edge's time step
    // races the RAM's sampling and loses the write of word 0.
    for (int index = 0; index < SP_DEPTH; index++) begin
      sp_address = index[$clog2(SP_DEPTH)-1:0];
      sp_write_data = '0;
      wide_address = index[$clog2(WIDE_DEPTH)-1:0] % WIDE_DEPTH;
      wide_write_data = '0;
      rf_write_address = index[$clog2(RF_DEPTH)-1:0] % RF_DEPTH;
      rf_write_data = '0;
      @(negedge clk);
    end

    $display("ram: running %0d random operations", OPERATIONS);
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      sp_enable = ($urandom % 4) != 0;
      sp_write = $urandom % 2;
      sp_address = $urandom % SP_DEPTH;
      sp_write_data = random_word();
      wide_enable = ($urandom % 4) != 0;
      wide_write = $urandom % 2;
      wide_address = $urandom % WIDE_DEPTH;
      wide_write_data = random_word();
      rf_write = $urandom % 2;
      rf_write_address = $urandom % RF_DEPTH;
      rf_write_data = random_word();
      rf_read = $urandom % 2;
      rf_read_address = $urandom % RF_DEPTH;

      if (sp_enable && !sp_write) begin
        sp_expected.push_back(sp_model[sp_address]);
        sp_due.push_back(cycle + 2);
      end
      if (wide_enable && !wide_write) begin
        wide_expected.push_back(wide_model[wide_address]);
        wide_due.push_back(cycle + 1);
      end
      if (rf_read) begin
        rf_expected.push_back(rf_model[rf_read_address]);
        rf_due.push_back(cycle + 2);
      end
      if (sp_enable && sp_write) sp_model[sp_address] = sp_write_data;
      if (wide_enable && wide_write) wide_model[wide_address] = wide_write_data;
      if (rf_write) rf_model[rf_write_address] = rf_write_data;

      @(posedge clk);
      cycle++;
      @(negedge clk);
      if (sp_due.size() > 0 && sp_due[0] == cycle) begin
        checks++;
        if (sp_read_data !== sp_expected[0]) begin
          errors++;
          $display("ERROR: single-port read mismatch at cycle %0d", cycle);
        end
        void'(sp_due.pop_front());
        void'(sp_expected.pop_front());
      end
      if (wide_due.size() > 0 && wide_due[0] == cycle) begin
        checks++;
        if (wide_read_data !== wide_expected[0]) begin
          errors++;
          $display("ERROR: wide read mismatch at cycle %0d", cycle);
        end
        void'(wide_due.pop_front());
        void'(wide_expected.pop_front());
      end
      if (rf_due.size() > 0 && rf_due[0] == cycle) begin
        checks++;
        if (rf_read_data !== rf_expected[0]) begin
          errors++;
          $display("ERROR: register-file read mismatch at cycle %0d", cycle);
        end
        void'(rf_due.pop_front());
        void'(rf_expected.pop_front());
      end
    end

    $display("ram: %0d reads checked, %0d errors", checks, errors);
    if (errors == 0 && checks > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: ram test failed");
    end
    $finish;
  end

endmodule
