// Register file testbench

module pbd_csr_tb;
  import pbd_pkg::*;
  import pbd_apb_tb_pkg::*;

  localparam int UNIT_IDLE_W = 11 + NUM_ENGINES;
  localparam int MAX_REGISTERS = 256;
  localparam longint WATCHDOG_CYCLES = 200_000;

  // Clock and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Unit reset through its pipeline register, as in pbd_top, and the reset of the previous edge
  logic unit_rst_n;
  logic rst_n_d = 1'b0;

  pbd_reset_pipe u_reset_pipe (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_rst_n(unit_rst_n)
  );

  // Hold the assertions off until the reset has reached the design
  pbd_tb_assert_hold #(
      .EDGES(2)
  ) u_assert_hold (
      .i_clk(clk)
  );

  always @(posedge clk) rst_n_d <= rst_n;

  // APB requester, with a random pprot that the register file must ignore
  pbd_apb_if #(
      .RANDOM_PROT(1'b1)
  ) apb (
      .i_clk  (clk),
      .i_cycle(cycle)
  );

  // DUT ports
  config_t config_out;
  status_t status_in;
  logic [UNIT_IDLE_W-1:0] unit_idle;
  logic read_error = 1'b0;
  logic write_error = 1'b0;
  logic frame_mismatch = 1'b0;
  logic sample_dropped = 1'b0;
  logic report_valid = 1'b0;
  status_e report_status = STATUS_CRC_PASS;
  logic [31:0] report_latency = '0;
  logic report_discarded = 1'b0;
  logic irq;
  logic [15:0] debug_address;
  logic [31:0] debug_write_data;
  logic [3:0] debug_strobe;
  logic debug_write;
  logic [31:0] debug_read_value;
  logic debug_read_defined;
  logic debug_stopped = 1'b0;

  pbd_csr dut (
      .i_clk             (clk),
      .i_rst_n           (unit_rst_n),
      .i_port_rst_n      (rst_n),
      .s_apb_psel        (apb.psel),
      .s_apb_penable     (apb.penable),
      .s_apb_pwrite      (apb.pwrite),
      .s_apb_paddr       (apb.paddr),
      .s_apb_pwdata      (apb.pwdata),
      .s_apb_pstrb       (apb.pstrb),
      .s_apb_pprot       (apb.pprot),
      .s_apb_pready      (apb.pready),
      .s_apb_prdata      (apb.prdata),
      .s_apb_pslverr     (apb.pslverr),
      .o_config          (config_out),
      .i_status          (status_in),
      .i_unit_idle       (unit_idle),
      .i_read_error      (read_error),
      .i_write_error     (write_error),
      .i_frame_mismatch  (frame_mismatch),
      .i_sample_dropped  (sample_dropped),
      .i_report_valid    (report_valid),
      .i_report_status   (report_status),
      .i_report_latency  (report_latency),
      .i_report_discarded(report_discarded),
      .o_irq             (irq),
      .o_debug_address   (debug_address),
      .o_debug_write_data(debug_write_data),
      .o_debug_strobe    (debug_strobe),
      .o_debug_write     (debug_write),
      .i_debug_read_value(debug_read_value),
      .i_debug_read_defined(debug_read_defined),
      .i_debug_stopped   (debug_stopped)
  );

  // Stand-in for the debug unit with its two register stages. The value names the address and
  // the cycle in which it was formed, and addresses with bit 2 set are undefined.
  logic [15:0] standin_address_r;

  always_ff @(posedge clk) begin
    standin_address_r  <= debug_address;
    debug_read_value   <= {standin_address_r, 16'(cycle)};
    debug_read_defined <= !standin_address_r[2];
  end

  function automatic bit standin_defined(input logic [15:0] address);
    return !address[2];
  endfunction

  // Register list from the register map
  int register_count;
  string reg_name[MAX_REGISTERS];
  logic [15:0] reg_address[MAX_REGISTERS];
  string reg_reset[MAX_REGISTERS];
  string reg_access[MAX_REGISTERS];
  logic [31:0] reg_mask[MAX_REGISTERS];
  logic [31:0] shadow[int];
  bit defined_address[int];

  string test_name;
  int errors = 0;

  function automatic void fail(input string message);
    $display("ERROR: %s (cycle %0d)", message, cycle);
    errors++;
  endfunction

  task automatic load_map();
    string path;
    int file;
    int count;
    if (!$value$plusargs("cases=%s", path)) path = "build/output/csr";
    path = {path, "/registers.txt"};
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("ERROR: cannot open %s, run dv/unit/csr/prepare first", path);
      $fatal(1);
    end
    count = $fscanf(file, "%d\n", register_count);
    if (count != 1 || register_count < 1 || register_count > MAX_REGISTERS) begin
      $display("ERROR: bad register count in %s", path);
      $fatal(1);
    end
    for (int index = 0; index < register_count; index++) begin
      count = $fscanf(
          file,
          "%s %h %s %s %h\n",
          reg_name[index],
          reg_address[index],
          reg_reset[index],
          reg_access[index],
          reg_mask[index]
      );
      if (count != 5) begin
        $display("ERROR: register line %0d unreadable", index);
        $fatal(1);
      end
      defined_address[int'(reg_address[index])] = 1'b1;
    end
    $fclose(file);
    $display("loaded %0d registers from %s", register_count, path);
  endtask

  task automatic read_register(input logic [15:0] address, output logic [31:0] value);
    bit error;
    apb.transfer(1'b0, address, '0, 4'b0000, value, error);
    if (error) fail($sformatf("pslverr on read of defined address %h", address));
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] value,
                                input logic [3:0] strobe);
    logic [31:0] unused;
    bit error;
    apb.transfer(1'b1, address, value, strobe, unused, error);
    if (error) fail($sformatf("pslverr on write of defined address %h", address));
  endtask

  // Value a register shows when it mirrors an input
  function automatic logic [31:0] input_value(input logic [15:0] address);
    case (address)
      16'h000C: return {3'd0, unit_idle, 12'd0, 3'b000, &unit_idle};
      16'h0020: return status_in.frame_reference[31:0];
      16'h0024: return status_in.frame_reference[63:32];
      16'h0040: return status_in.desc_consumer;
      16'h005C: return status_in.report_producer;
      16'h034C: return 32'(status_in.pages_in_use);
      default:  return 32'hDEAD_BEEF;
    endcase
  endfunction

  // Apply the write rules of the register map
  function automatic logic [31:0] written_value(input int index, input logic [31:0] old_value,
                                                input logic [31:0] data, input logic [3:0] strobe);
    logic [31:0] value;
    for (int lane = 0; lane < 4; lane++) begin
      value[8*lane+:8] = strobe[lane] ? data[8*lane+:8] : old_value[8*lane+:8];
    end
    value = value & reg_mask[index];
    if (reg_name[index] == "ITERATION_LIMIT") begin
      if (value == 0) value = 1;
      if (value > 10) value = 10;
    end
    if (reg_name[index] == "DESC_SIZE_LOG2" || reg_name[index] == "REPORT_SIZE_LOG2") begin
      if (value > 16) value = 16;
    end
    if (reg_name[index].substr(0, 10) == "APSK_RATIO[") begin
      if (value < 32'h2000) value = 32'h2000;
      if (value > 32'h4000) value = 32'h4000;
    end
    return value;
  endfunction

  // Fill the shadow with reset values
  task automatic reset_shadow();
    shadow.delete();
    for (int index = 0; index < register_count; index++) begin
      if (reg_reset[index] != "-") shadow[int'(reg_address[index])] = reg_reset[index].atohex();
    end
  endtask

  // Read every register and compare with the shadow or the inputs
  task automatic check_all(input string phase);
    for (int index = 0; index < register_count; index++) begin
      logic [31:0] value;
      logic [31:0] expected;
      read_register(reg_address[index], value);
      if (reg_reset[index] == "-") begin
        expected = input_value(reg_address[index]);
        if (reg_name[index] == "STATUS") expected[3:1] = shadow_sticky;
      end else begin
        expected = shadow[int'(reg_address[index])];
      end
      if (value !== expected) begin
        fail($sformatf(
             "%s: %s at %h reads %h, expected %h",
             phase,
             reg_name[index],
             reg_address[index],
             value,
             expected
             ));
      end
    end
    $display("%s: %0d registers checked", phase, register_count);
  endtask

  logic [2:0] shadow_sticky = '0;

  // Expected configuration from the shadow registers
  task automatic check_config(input string phase);
    config_t expected;
    expected = '0;
    expected.enable = shadow[16'h0008][0];
    expected.early_stop_disable = shadow[16'h0008][1];
    expected.frame_period = shadow[16'h0018];
    expected.desc_base = {shadow[16'h0034], shadow[16'h0030]};
    expected.desc_size_log2 = shadow[16'h0038][4:0];
    expected.desc_producer = shadow[16'h003C];
    expected.report_base = {shadow[16'h0054], shadow[16'h0050]};
    expected.report_size_log2 = shadow[16'h0058][4:0];
    expected.report_consumer = shadow[16'h0060];
    expected.setup_margin = shadow[16'h0070];
    expected.detect_threshold = shadow[16'h0074][15:0];
    expected.noise_shift = shadow[16'h0074][19:16];
    expected.iteration_limit = shadow[16'h0078][3:0];
    expected.gardner_gain = shadow[16'h007C][7:0];
    expected.dd_gain = shadow[16'h007C][15:8];
    for (int entry = 0; entry < UW_ENTRIES; entry++) begin
      expected.uw_length[entry] = shadow[16'h0080+4*entry][7:0];
      for (int word = 0; word < 8; word++) begin
        expected.uw_symbols[entry][32*word+:32] = shadow[16'h0100+32*entry+4*word];
      end
    end
    for (int tap = 0; tap < MF_UNIQUE_TAPS; tap++) begin
      expected.mf_taps[tap] = shadow[16'h00A0+4*tap][15:0];
    end
    for (int rate = 0; rate < APSK_TABLES; rate++) begin
      expected.apsk_ratio[rate]  = shadow[16'h0200+4*rate][15:0];
      expected.apsk_labels[rate] = {shadow[16'h0284+8*rate], shadow[16'h0280+8*rate]};
    end
    if (config_out !== expected) begin
      fail($sformatf("%s: configuration output differs from the registers", phase));
      if (config_out.mf_taps !== expected.mf_taps) $display("  matched filter taps differ");
      if (config_out.uw_symbols !== expected.uw_symbols) $display("  UW symbols differ");
      if (config_out.apsk_labels !== expected.apsk_labels) $display("  APSK labels differ");
    end
  endtask

  // Write every register once with random data and strobes
  task automatic write_all(input bit random_strobes);
    for (int index = 0; index < register_count; index++) begin
      logic [31:0] data;
      logic [3:0] strobe;
      int address;
      address = int'(reg_address[index]);
      data = $urandom;
      strobe = random_strobes ? 4'($urandom) : 4'b1111;
      if (reg_name[index] == "CTRL") data[0] = 1'b0;
      write_register(reg_address[index], data, strobe);
      if (reg_access[index] == "RW") begin
        shadow[address] = written_value(index, shadow[address], data, strobe);
      end
    end
  endtask

  // Pulse one event input for a cycle
  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Bus never ready and interrupt low in every cycle after an edge with reset low
  always @(posedge clk) begin
    if (!rst_n_d && cycle > 1) begin
      if (apb.pready) fail("pready high after a reset edge");
      if (irq) fail("irq high after a reset edge");
    end
  end

  // Error response only in the access phase of a transfer
  always @(posedge clk) begin
    if (rst_n && cycle > 1 && !(apb.psel && apb.penable) && apb.pslverr) begin
      fail("pslverr high outside the access phase of a transfer");
    end
  end

  // Check every transfer against the specified wait states, cycle by cycle
  logic [15:0] checked_address;
  int apb_errors;
  longint transfers_checked;
  longint window_transfers_checked;
  longint debug_writes_seen;

  pbd_apb_checker #(
      .FIRST_IDLE_CYCLE (2),
      .CHECK_IDLE_ERROR (1'b0),
      .CHECK_DEBUG_WRITE(1'b1)
  ) u_apb_checker (
      .i_clk                     (clk),
      .i_rst_n                   (rst_n),
      .i_cycle                   (cycle),
      .i_psel                    (apb.psel),
      .i_penable                 (apb.penable),
      .i_pwrite                  (apb.pwrite),
      .i_paddr                   (apb.paddr),
      .i_pwdata                  (apb.pwdata),
      .i_pstrb                   (apb.pstrb),
      .i_pready                  (apb.pready),
      .i_pslverr                 (apb.pslverr),
      .i_debug_address           (debug_address),
      .i_debug_write_data        (debug_write_data),
      .i_debug_strobe            (debug_strobe),
      .i_debug_write             (debug_write),
      .i_transfer_defined        (standin_defined(checked_address)),
      .o_transfer_address        (checked_address),
      .o_errors                  (apb_errors),
      .o_transfers_checked       (transfers_checked),
      .o_window_transfers_checked(window_transfers_checked),
      .o_debug_writes_seen       (debug_writes_seen)
  );

  // Index of a register of the map by address
  function automatic int register_index(input logic [15:0] address);
    for (int index = 0; index < register_count; index++) begin
      if (reg_address[index] == address) return index;
    end
    return -1;
  endfunction

  // Write and read back every register, then window and moving inputs, all back to back
  task automatic test_back_to_back();
    transfer_t transfers[$];
    logic [31:0] expected[$];
    bit expected_error[$];
    bit vary;
    int checked;
    checked = 0;
    for (int round = 0; round < 4; round++) begin
      transfers.delete();
      expected.delete();
      expected_error.delete();
      for (int index = 0; index < register_count; index++) begin
        logic [31:0] data;
        logic [3:0] strobe;
        int address;
        address = int'(reg_address[index]);
        data = $urandom;
        strobe = 4'($urandom);
        if (reg_name[index] == "CTRL") data[0] = 1'b0;

        // Leave the interrupt and status bits alone, their clears are checked by irq
        if (reg_access[index] == "W1C") strobe = 4'b0000;
        transfers.push_back('{1'b1, reg_address[index], data, strobe, '0, 1'b0, 0});
        expected.push_back('0);
        expected_error.push_back(1'b0);
        if (reg_access[index] == "RW") begin
          shadow[address] = written_value(index, shadow[address], data, strobe);
        end
        transfers.push_back('{1'b0, reg_address[index], '0, '0, '0, 1'b0, 0});
        expected.push_back((reg_reset[index] == "-") ? input_value(reg_address[index]) :
                               shadow[address]);
        if (reg_name[index] == "STATUS") expected[$][3:1] = shadow_sticky;
        expected_error.push_back(1'b0);
      end

      // Window reads and writes between ordinary ones, defined and undefined
      for (int probe = 0; probe < 40; probe++) begin
        logic [15:0] address;
        address = 16'h0800 + 16'($urandom_range(0, 16'h07FF) & 16'h07FC);
        transfers.push_back('{$urandom_range(0, 1), address, $urandom, 4'($urandom), '0, 1'b0, 0});
        expected.push_back('0);
        expected_error.push_back(!standin_defined(address));
        transfers.push_back('{1'b0, 16'h0000, '0, '0, '0, 1'b0, 0});
        expected.push_back(32'h5042_444D);
        expected_error.push_back(1'b0);
      end

      // Moving input behind DESC_CONSUMER, read with no gap
      for (int probe = 0; probe < 20; probe++) begin
        transfers.push_back('{1'b0, 16'h0040, '0, '0, '0, 1'b0, 0});
        expected.push_back('0);
        expected_error.push_back(1'b0);
      end
      vary_consumer = 1'b1;
      apb.back_to_back(transfers);
      vary_consumer = 1'b0;
      @(negedge clk);
      status_in.desc_consumer = 32'h1357_9BDF;

      foreach (transfers[position]) begin
        logic [31:0] want;
        want = expected[position];
        if (transfers[position].address == 16'h0040) want = 32'(transfers[position].setup);
        if (in_window(transfers[position].address) && !transfers[position].write &&
            !expected_error[position]) begin
          want = {transfers[position].address, 16'(transfers[position].setup + 3)};
        end
        if (transfers[position].error !== expected_error[position]) begin
          fail($sformatf("pslverr %b on %h, expected %b", transfers[position].error,
                         transfers[position].address, expected_error[position]));
        end
        if (!transfers[position].write && transfers[position].read_data !== want) begin
          fail($sformatf("read of %h set up in cycle %0d gave %h, expected %h",
                         transfers[position].address, transfers[position].setup,
                         transfers[position].read_data, want));
        end
        if (transfers[position].write && transfers[position].read_data !== '0) begin
          fail($sformatf("write of %h returned prdata %h", transfers[position].address,
                         transfers[position].read_data));
        end
        if (position > 0 && transfers[position].setup != transfers[position-1].setup +
            (in_window(transfers[position-1].address) ? WINDOW_WAIT_STATES + 2 : 2)) begin
          fail($sformatf("transfer %0d did not follow the previous one directly", position));
        end
        checked++;
      end
    end
    if (debug_writes_seen == 0) fail("no debug window write was seen");
    $display("back_to_back: %0d back-to-back transfers, %0d window writes passed on", checked,
             debug_writes_seen);
  endtask

  // Drive DESC_CONSUMER with the number of the current cycle
  bit vary_consumer = 1'b0;

  always @(negedge clk) if (vary_consumer) status_in.desc_consumer = 32'(cycle);

  // Reset in the first cycle after a transfer, then a read in the first cycle after reset
  task automatic reset_after(input bit write, input logic [15:0] address, input logic [31:0] data,
                             input logic [15:0] first_address, input logic [31:0] first_value,
                             input bit first_error);
    logic [31:0] value;
    bit error;
    apb.transfer(write, address, data, 4'b1111, value, error);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = first_address;
    apb.pstrb = 4'b0000;
    @(posedge clk);
    @(negedge clk);
    apb.penable = 1'b1;
    forever begin
      @(posedge clk);
      if (apb.pready) break;
    end
    if (apb.pslverr !== first_error || (!first_error && apb.prdata !== first_value)) begin
      fail($sformatf("read of %h in the first cycle after reset gave %h, pslverr %b",
                     first_address, apb.prdata, apb.pslverr));
    end
    apb.accesses++;
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic test_reset_after_transfer();
    // An ordinary write, a window write and a window read, each followed by a reset
    reset_after(1'b1, 16'h0078, 32'h3, 16'h0078, 32'hA, 1'b0);
    reset_after(1'b1, 16'h0810, 32'h1234_5678, 16'h0014, 32'h0, 1'b0);
    reset_after(1'b0, 16'h0A20, '0, 16'h0078, 32'hA, 1'b0);
    reset_after(1'b1, 16'h0014, 32'h1F, 16'h0804, 32'h0, 1'b1);
    reset_shadow();
    shadow_sticky = '0;
    check_all("after resets in the cycle after a transfer");
    check_config("after resets in the cycle after a transfer");
    $display("reset_after_transfer: four resets in the cycle after a transfer");
  endtask

  task automatic test_irq();
    logic [31:0] value;
    // Events latch whether or not they are enabled
    pulse(report_valid);
    pulse(write_error);
    read_register(16'h0010, value);
    if (value !== 32'h5) fail($sformatf("IRQ_STATUS %h after two events, expected 5", value));
    repeat (3) @(posedge clk);
    if (irq) fail("irq raised with no bit enabled");

    // Enable one bit and see the level
    write_register(16'h0014, 32'h4, 4'b0001);
    repeat (3) @(posedge clk);
    if (!irq) fail("irq low with an enabled event pending");
    read_register(16'h000C, value);
    if (value[3:1] !== 3'b010) fail($sformatf("STATUS sticky bits %b, expected 010", value[3:1]));

    // Clear without the strobe does nothing, with it clears
    write_register(16'h0010, 32'h4, 4'b0010);
    read_register(16'h0010, value);
    if (value !== 32'h5) fail("IRQ_STATUS cleared by a write without the byte strobe");
    write_register(16'h0010, 32'h4, 4'b0001);
    read_register(16'h0010, value);
    if (value !== 32'h1) fail($sformatf("IRQ_STATUS %h after clearing bit 2, expected 1", value));
    repeat (3) @(posedge clk);
    if (irq) fail("irq still high after its bit was cleared");
    write_register(16'h000C, 32'hE, 4'b0001);
    read_register(16'h000C, value);
    if (value[3:1] !== 3'b000) fail("STATUS sticky bits not cleared by writing ones");

    // An event in the clearing cycle wins
    fork
      write_register(16'h0010, 32'hF, 4'b1111);
      begin
        // The write takes effect at the end of the access phase, two cycles after it starts
        @(negedge clk);
        @(negedge clk);
        frame_mismatch = 1'b1;
        @(negedge clk);
        frame_mismatch = 1'b0;
      end
    join
    read_register(16'h0010, value);
    if (value !== 32'h8)
      fail($sformatf("IRQ_STATUS %h, expected the same-cycle event to stay set", value));
    write_register(16'h0014, 32'h8, 4'b0001);
    repeat (3) @(posedge clk);
    if (!irq) fail("irq low for an enabled frame mismatch");
    write_register(16'h0010, 32'h8, 4'b0001);
    repeat (3) @(posedge clk);
    if (irq) fail("irq high after the last bit was cleared");
    pulse(read_error);
    read_register(16'h000C, value);
    if (value[1] !== 1'b1) fail("descriptor read error not sticky in STATUS");
    shadow_sticky = 3'b101;
    shadow[16'h0010] = 32'h2;
    shadow[16'h0014] = 32'h8;
    shadow[16'h0300] = 32'h1;
    $display("irq: events, enable, write-one-to-clear and the same-cycle rule checked");
  endtask

  task automatic test_stats();
    logic [31:0] value;
    int expected_count[9];
    longint expected_max;
    int discards;
    int drops;
    expected_max = 0;
    discards = 0;
    drops = 0;
    for (int status = 0; status < 9; status++) expected_count[status] = 0;
    for (int index = 0; index < 300; index++) begin
      int status;
      @(negedge clk);
      status = $urandom_range(0, 8);
      report_status = status_e'(status);
      report_latency = $urandom_range(0, 20000);
      report_valid = ($urandom_range(0, 2) != 0);
      report_discarded = ($urandom_range(0, 4) == 0);
      sample_dropped = ($urandom_range(0, 3) == 0);
      if (report_valid) begin
        expected_count[status]++;
        if (report_latency > expected_max) expected_max = report_latency;
      end
      if (report_discarded) discards++;
      if (sample_dropped) drops++;
    end
    @(negedge clk);
    report_valid = 1'b0;
    report_discarded = 1'b0;
    sample_dropped = 1'b0;
    shadow[16'h0010] = (expected_count.sum() != 0) ? 32'h1 : 32'h0;
    for (int status = 0; status < 9; status++) begin
      read_register(16'h0300 + 16'(4 * status), value);
      if (value !== 32'(expected_count[status])) begin
        fail($sformatf("REPORT_COUNT[%0d] %0d, expected %0d", status, value, expected_count[status]
             ));
      end
      shadow[16'h0300+4*status] = value;
    end
    read_register(16'h0340, value);
    if (value !== 32'(discards))
      fail($sformatf("REPORTS_DISCARDED %0d, expected %0d", value, discards));
    shadow[16'h0340] = value;
    read_register(16'h0344, value);
    if (value !== 32'(drops)) fail($sformatf("DROPPED_SAMPLES %0d, expected %0d", value, drops));
    shadow[16'h0344] = value;
    read_register(16'h0348, value);
    if (value !== 32'(expected_max))
      fail($sformatf("MAX_LATENCY %0d, expected %0d", value, expected_max));
    shadow[16'h0348] = value;
    $display("stats: 300 cycles of events counted, largest latency %0d", expected_max);
  endtask

  // Bench model of the registers that the instance changes, run while a test stirs the inputs
  bit modelling = 1'b0;
  bit stirring = 1'b0;
  logic [4:0] model_irq_status = '0;
  logic [4:0] model_irq_enable = '0;
  logic [3:1] model_sticky = '0;
  logic [31:0] model_count[9] = '{default: '0};
  logic [31:0] model_discarded = '0;
  logic [31:0] model_dropped = '0;
  logic [31:0] model_max = '0;
  bit read_pending = 1'b0;
  logic [15:0] pending_address;
  logic [31:0] pending_word;
  int model_reads = 0;
  int moved_reads = 0;

  // Word the model holds for an address
  function automatic logic [31:0] model_word(input logic [15:0] address);
    logic [31:0] word;
    case (address)
      16'h000C: begin
        word = input_value(address);
        word[3:1] = model_sticky;
      end
      16'h0010: word = 32'(model_irq_status);
      16'h0014: word = 32'(model_irq_enable);
      16'h0340: word = model_discarded;
      16'h0344: word = model_dropped;
      16'h0348: word = model_max;
      default: begin
        if (address >= 16'h0300 && address < 16'h0324) word = model_count[(address-16'h0300)/4];
        else if (shadow.exists(int'(address))) word = shadow[int'(address)];
        else word = input_value(address);
      end
    endcase
    return word;
  endfunction

  // Check each read against the model's word of its setup phase, then apply writes and events
  always @(posedge clk) begin
    if (modelling) begin
      if (apb.psel && apb.penable && apb.pready && !apb.pwrite && read_pending) begin
        if (apb.prdata !== pending_word) begin
          fail($sformatf(
               "read of %h gave %h, the word of its setup phase was %h",
               pending_address,
               apb.prdata,
               pending_word
               ));
        end
        if (model_word(pending_address) !== pending_word) moved_reads++;
        model_reads++;
        read_pending = 1'b0;
      end
      if (apb.psel && !apb.penable && !apb.pwrite) begin
        read_pending = 1'b1;
        pending_address = apb.paddr;
        pending_word = model_word(apb.paddr);
      end

      if (apb.psel && apb.penable && apb.pready && apb.pwrite) begin
        if (apb.paddr == 16'h0010 && apb.pstrb[0]) model_irq_status &= ~apb.pwdata[4:0];
        if (apb.paddr == 16'h000C && apb.pstrb[0]) model_sticky &= ~apb.pwdata[3:1];
        if (apb.paddr == 16'h0014 && apb.pstrb[0]) model_irq_enable = apb.pwdata[4:0];
      end
      model_irq_status |= {debug_stopped, frame_mismatch, write_error, read_error, report_valid};
      model_sticky |= {frame_mismatch, write_error, read_error};
      if (report_valid) begin
        model_count[int'(report_status)]++;
        if (report_latency > model_max) model_max = report_latency;
      end
      if (report_discarded) model_discarded++;
      if (sample_dropped) model_dropped++;
    end
  end

  // Change every input of a live register in random cycles
  always @(negedge clk) begin
    if (stirring) begin
      read_error = ($urandom_range(0, 7) == 0);
      write_error = ($urandom_range(0, 7) == 0);
      frame_mismatch = ($urandom_range(0, 7) == 0);
      debug_stopped = ($urandom_range(0, 7) == 0);
      report_valid = ($urandom_range(0, 3) == 0);
      report_status = status_e'($urandom_range(0, 8));
      report_latency = $urandom_range(0, 32'(cycle) * 4);
      report_discarded = ($urandom_range(0, 3) == 0);
      sample_dropped = ($urandom_range(0, 3) == 0);
      if ($urandom_range(0, 2) == 0) unit_idle = UNIT_IDLE_W'($urandom);
      if ($urandom_range(0, 1) == 0) status_in.frame_reference += 64'($urandom_range(1, 4000));
      if ($urandom_range(0, 1) == 0) status_in.desc_consumer = $urandom;
      if ($urandom_range(0, 1) == 0) status_in.report_producer = $urandom;
      if ($urandom_range(0, 2) == 0) status_in.pages_in_use = 8'($urandom_range(0, 128));
    end
  end

  // Back-to-back reads of the live registers with events in their setup phases, and clears
  task automatic test_setup_events();
    logic [15:0] live[] = '{
        16'h000C,
        16'h0010,
        16'h0020,
        16'h0024,
        16'h0040,
        16'h005C,
        16'h0340,
        16'h0344,
        16'h0348,
        16'h034C
    };
    transfer_t transfers[$];
    modelling = 1'b1;
    stirring  = 1'b1;
    for (int round = 0; round < 8; round++) begin
      transfers.delete();
      for (int index = 0; index < 150; index++) begin
        logic [15:0] address;
        case ($urandom_range(
            0, 9
        ))
          0, 1: begin
            address = ($urandom_range(0, 1) == 0) ? 16'h0010 : 16'h000C;
            transfers.push_back('{1'b1, address, $urandom, 4'($urandom) | 4'b0001, '0, 1'b0, 0});
            transfers.push_back('{1'b0, address, '0, '0, '0, 1'b0, 0});
          end
          2: begin
            address = ($urandom_range(0, 1) == 0) ? 16'h0014 : 16'h0000;
            transfers.push_back('{1'b0, address, '0, '0, '0, 1'b0, 0});
          end
          3: begin
            address = 16'h0300 + 16'(4 * $urandom_range(0, 8));
            transfers.push_back('{1'b0, address, '0, '0, '0, 1'b0, 0});
          end
          default: begin
            address = live[$urandom_range(0, live.size()-1)];
            transfers.push_back('{1'b0, address, '0, '0, '0, 1'b0, 0});
          end
        endcase
      end
      apb.back_to_back(transfers);

      // Leave gaps of a few idle cycles as well
      repeat (20) begin
        logic [31:0] value;
        repeat ($urandom_range(0, 2)) @(negedge clk);
        read_register(live[$urandom_range(0, live.size()-1)], value);
      end
    end

    // Let the last events settle, then hand the model to the shadow
    stirring = 1'b0;
    @(negedge clk);
    {read_error, write_error, frame_mismatch, debug_stopped} = '0;
    {report_valid, report_discarded, sample_dropped} = '0;
    repeat (2) @(posedge clk);
    modelling = 1'b0;
    shadow[16'h0010] = 32'(model_irq_status);
    shadow[16'h0014] = 32'(model_irq_enable);
    shadow_sticky = model_sticky;
    for (int status = 0; status < 9; status++) shadow[16'h0300+4*status] = model_count[status];
    shadow[16'h0340] = model_discarded;
    shadow[16'h0344] = model_dropped;
    shadow[16'h0348] = model_max;
    if (model_reads < 1000)
      fail($sformatf("only %0d reads checked against the model", model_reads));
    if (moved_reads < 100) fail($sformatf("only %0d reads saw their word change", moved_reads));
    $display("setup_events: %0d reads checked, %0d of them changed at the end of the setup phase",
             model_reads, moved_reads);
  endtask

  task automatic test_slverr();
    logic [31:0] value;
    bit error;
    int probes;
    probes = 0;
    while (probes < 300) begin
      logic [15:0] address;
      bit write;
      case ($urandom_range(
          0, 3
      ))
        0: address = 16'h0800 + 16'($urandom_range(0, 16'h07FF));
        1: address = 16'($urandom) | 16'h0001;
        default: address = 16'($urandom) & 16'hFFFC;
      endcase
      if (defined_address.exists(int'(address))) continue;
      if (in_window(address) && standin_defined(address)) continue;
      write = $urandom_range(0, 1);
      apb.transfer(write, address, $urandom, 4'b1111, value, error);
      if (!error) fail($sformatf("no pslverr for undefined address %h", address));
      if (!write && value !== '0)
        fail($sformatf("read of undefined address %h returned %h", address, value));
      probes++;
    end
    $display("slverr: %0d undefined or unaligned accesses refused", probes);
  endtask

  initial begin
    logic [31:0] value;
    bit error;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    $display("csr test %s", test_name);
    load_map();
    status_in.desc_consumer = 32'h1357_9BDF;
    status_in.report_producer = 32'h0246_8ACE;
    status_in.frame_reference = 64'h0123_4567_89AB_CDEF;
    status_in.pages_in_use = 8'd77;
    unit_idle = '1;
    reset_shadow();

    // Leave reset and read in the very first cycle after it
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b1;
    apb.psel   = 1'b1;
    apb.paddr  = 16'h0000;
    apb.pwrite = 1'b0;
    @(negedge clk);
    apb.penable = 1'b1;
    forever begin
      @(posedge clk);
      if (apb.pready) break;
    end
    if (apb.prdata !== 32'h5042_444D || apb.pslverr)
      fail($sformatf("first read after reset gave %h", apb.prdata));
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    $display("first access after reset returned ID %h", apb.prdata);

    case (test_name)
      "reset_values": begin
        check_all("reset values");
        check_config("reset values");
        unit_idle = UNIT_IDLE_W'(13'h0AAA);
        check_all("idle inputs changed");
      end
      "access": begin
        write_all(1'b0);
        check_all("after full writes");
        check_config("after full writes");
        $display("clamp rules: iteration limit, ring ratios and ring sizes");
        foreach (reg_name[index]) begin
          if (index < register_count && reg_name[index] == "ITERATION_LIMIT") begin
            logic [31:0] probe[4] = '{32'h0, 32'hB, 32'hF, 32'h5};
            for (int trial = 0; trial < 4; trial++) begin
              write_register(reg_address[index], probe[trial], 4'b1111);
              shadow[int'(reg_address[index])] = written_value(index, 0, probe[trial], 4'b1111);
              read_register(reg_address[index], value);
              if (value !== shadow[int'(reg_address[index])]) begin
                fail($sformatf("ITERATION_LIMIT write %h reads %h", probe[trial], value));
              end
            end
          end
          if (index < register_count && reg_name[index].substr(0, 10) == "APSK_RATIO[") begin
            logic [31:0] probe[5] = '{32'h0, 32'h1FFF, 32'h2000, 32'h4000, 32'hFFFF};
            logic [31:0] expected_ratio[5] = '{32'h2000, 32'h2000, 32'h2000, 32'h4000, 32'h4000};
            for (int trial = 0; trial < 5; trial++) begin
              write_register(reg_address[index], probe[trial], 4'b1111);
              shadow[int'(reg_address[index])] = written_value(index, 0, probe[trial], 4'b1111);
              read_register(reg_address[index], value);
              if (value !== expected_ratio[trial]) begin
                fail($sformatf("APSK_RATIO write %h reads %h", probe[trial], value));
              end
            end
          end
        end
        write_register(16'h0058, 32'h1F, 4'b1111);
        read_register(16'h0058, value);
        if (value !== 32'd16) fail($sformatf("REPORT_SIZE_LOG2 write 31 reads %0d", value));
        shadow[16'h0058] = value;
        check_config("after clamps");
      end
      "strobe": begin
        for (int round = 0; round < 3; round++) begin
          write_all(1'b1);
          check_all($sformatf("strobe round %0d", round));
        end
        check_config("after strobed writes");
      end
      "slverr": begin
        write_all(1'b0);
        test_slverr();
        check_all("after refused accesses");
        check_config("after refused accesses");
      end
      "irq": begin
        test_irq();
        check_all("after interrupts");
      end
      "stats": begin
        test_stats();
        check_all("after statistics");
      end
      "reset": begin
        // Reset in the middle of random writes, then access in the first cycle
        bit stop;
        stop = 1'b0;
        fork
          while (!stop) begin
            int index;
            logic [31:0] unused;
            bit refused;
            index = $urandom_range(0, register_count - 1);
            apb.transfer(1'b1, reg_address[index], $urandom, 4'($urandom), unused, refused);
          end
        join_none
        repeat (301) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        stop = 1'b1;
        apb.abandon = 1'b1;
        repeat (4) @(negedge clk);
        if (apb.pready) fail("pready high in reset");
        wait (!apb.psel);
        apb.abandon = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        apb.psel = 1'b1;
        apb.penable = 1'b0;
        apb.pwrite = 1'b0;
        apb.paddr = 16'h0078;
        @(negedge clk);
        apb.penable = 1'b1;
        forever begin
          @(posedge clk);
          if (apb.pready) break;
        end
        if (apb.prdata !== 32'hA || apb.pslverr) begin
          fail($sformatf("first read after the second reset gave %h", apb.prdata));
        end
        @(negedge clk);
        apb.psel = 1'b0;
        apb.penable = 1'b0;
        reset_shadow();
        shadow_sticky = '0;
        check_all("after reset in traffic");
        check_config("after reset in traffic");
      end
      "back_to_back": begin
        test_back_to_back();
        check_config("after back-to-back transfers");
      end
      "reset_after_transfer": test_reset_after_transfer();
      "setup_events": begin
        test_setup_events();
        check_all("after setup events");
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        $fatal(1);
      end
    endcase

    $display("%0d transfers checked cycle by cycle, %0d of them in the debug window",
             transfers_checked, window_transfers_checked);
    if (transfers_checked == 0) fail("no transfer was checked");

    $display("%0d APB accesses", apb.accesses);
    errors += apb_errors;
    if (errors != 0) begin
      $display("ERROR: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
