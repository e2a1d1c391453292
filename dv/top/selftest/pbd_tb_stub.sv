// Behavioural stand-in for the instance ports

// Acknowledge every rate change and reject every burst as invalid. That is enough outcome
// to exercise the testbench without the design.
module pbd_tb_stub (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        s_axis_sample_tvalid,
    output logic        s_axis_sample_tready,
    input  logic [23:0] s_axis_sample_tdata,
    input  logic [ 2:0] s_axis_sample_tid,
    input  logic [16:0] s_axis_sample_tuser,

    input logic [63:0] i_sample_count,
    input logic        i_frame_pulse,

    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [  3:0] m_axi_awid,
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awlock,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic [  3:0] m_axi_awqos,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    output logic [  3:0] m_axi_arid,
    output logic [ 63:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arlock,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic [  3:0] m_axi_arqos,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,
    input  logic [  3:0] m_axi_rid,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,

    output logic        m_axis_payload_tvalid,
    input  logic        m_axis_payload_tready,
    output logic [63:0] m_axis_payload_tdata,
    output logic [ 7:0] m_axis_payload_tkeep,
    output logic        m_axis_payload_tlast,
    output logic [ 2:0] m_axis_payload_tid,
    output logic [31:0] m_axis_payload_tuser,

    input  logic        s_apb_psel,
    input  logic        s_apb_penable,
    input  logic        s_apb_pwrite,
    input  logic [15:0] s_apb_paddr,
    input  logic [31:0] s_apb_pwdata,
    input  logic [ 3:0] s_apb_pstrb,
    input  logic [ 2:0] s_apb_pprot,
    output logic        s_apb_pready,
    output logic [31:0] s_apb_prdata,
    output logic        s_apb_pslverr,
    output logic        o_irq,

    input  logic i_debug_event,
    output logic o_debug_event
);
  import pbd_tb_pkg::*;

  typedef enum {
    FETCH_IDLE,
    FETCH_ADDRESS,
    FETCH_DATA,
    WRITE_ADDRESS,
    WRITE_FIRST,
    WRITE_SECOND,
    WRITE_RESPONSE,
    HALTED
  } fetch_state_e;

  KeyValues names;
  logic [31:0] registers[int];
  logic [31:0] descriptor_consumer;
  logic [31:0] report_producer;
  logic [255:0] descriptor;
  int beat;
  fetch_state_e state;
  logic read_valid;
  logic write_address_valid;
  logic write_valid;
  logic apb_ready;
  logic [31:0] irq_status;
  logic irq_r;
  logic report_event;
  logic read_error;
  logic read_error_event;
  logic write_error;
  logic write_error_event;
  logic [31:0] status_value;
  logic reference_taken;
  logic [63:0] frame_reference;
  logic [31:0] samples_dropped;
  logic first_number_seen;
  logic [15:0] first_number;
  logic [63:0] carrier_frame_start[8];
  logic [63:0] carrier_enable_time[8];
  logic [31:0] report_count[9];

  // Load the register offsets that the testbench uses
  initial begin
    string root;
    string name;
    names = new();
    if (!$value$plusargs("cases=%s", root)) fail("no +cases folder given");
    if (!$value$plusargs("case=%s", name)) fail("no +case given");
    names.load({root, "/", name, "/regmap.txt"});
  end

  function automatic int offset(string name);
    return int'(names.get(name));
  endfunction

  // Read a register that software may not have written yet
  function automatic logic [31:0] register(string name);
    return registers.exists(offset(name)) ? registers[offset(name)] : 32'h0;
  endfunction

  function automatic logic [63:0] base(string name);
    return {register({name, "_BASE_HI"}), register({name, "_BASE_LO"})};
  endfunction

  function automatic logic [31:0] ring_mask(string name);
    return (32'h1 << register({name, "_SIZE_LOG2"})) - 1;
  endfunction

  // Gate every handshake output with reset, as the interface requires
  assign s_axis_sample_tready = i_rst_n;
  assign m_axi_arvalid = read_valid && i_rst_n;
  assign m_axi_awvalid = write_address_valid && i_rst_n;
  assign m_axi_wvalid = write_valid && i_rst_n;
  assign s_apb_pready = apb_ready && i_rst_n;
  assign m_axis_payload_tvalid = 1'b0;
  assign m_axis_payload_tdata = '0;
  assign m_axis_payload_tkeep = '0;
  assign m_axis_payload_tlast = 1'b0;
  assign m_axis_payload_tid = '0;
  assign m_axis_payload_tuser = '0;
  assign o_irq = irq_r && i_rst_n;
  assign o_debug_event = 1'b0;
  assign m_axi_awid = 4'd1;
  assign m_axi_awlen = 8'd1;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_arid = 4'd2;
  assign m_axi_arlen = 8'd1;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_wstrb = '1;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'h2;
  assign m_axi_awprot = 3'h0;
  assign m_axi_awqos = 4'h0;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'h2;
  assign m_axi_arprot = 3'h0;
  assign m_axi_arqos = 4'h0;
  assign m_axi_bready = state == WRITE_RESPONSE;
  assign m_axi_rready = state == FETCH_DATA;

  // Collect the status bits
  always_comb begin
    status_value = {29'h0, write_error, read_error, 1'b0};
    if (state inside {FETCH_IDLE, HALTED}) status_value |= 32'(names.get("STATUS_IDLE"));
  end

  // Serve APB without wait states, sampling in the setup phase
  always_ff @(posedge i_clk) begin
    apb_ready <= 1'b0;
    s_apb_pslverr <= 1'b0;
    if (!i_rst_n) begin
      registers.delete();
      irq_status <= '0;
    end else begin
      irq_status <= irq_status | {29'h0, write_error_event, read_error_event, report_event};
    end
    if (i_rst_n && s_apb_psel && !s_apb_penable) begin
      int address;
      address = int'(s_apb_paddr);
      apb_ready <= 1'b1;
      s_apb_prdata <= 32'h0;
      if (address == offset("UNDEFINED_ADDRESS")) s_apb_pslverr <= 1'b1;
      else if (address == offset("IRQ_STATUS")) begin
        if (s_apb_pwrite)
          irq_status <= (irq_status & ~s_apb_pwdata) | {29'h0, write_error_event, read_error_event, report_event};
        s_apb_prdata <= irq_status;
      end else begin
        if (s_apb_pwrite) registers[address] = s_apb_pwdata;
        if (address == offset("ID")) s_apb_prdata <= 32'h5042_444d;
        else if (address == offset("DESC_CONSUMER")) s_apb_prdata <= descriptor_consumer;
        else if (address == offset("REPORT_PRODUCER")) s_apb_prdata <= report_producer;
        else if (address == offset("STATUS")) s_apb_prdata <= status_value;
        else if (address == offset("FRAME_REFERENCE_LO")) s_apb_prdata <= frame_reference[31:0];
        else if (address == offset("FRAME_REFERENCE_HI")) s_apb_prdata <= frame_reference[63:32];
        else if (address == offset("SAMPLES_DROPPED")) s_apb_prdata <= samples_dropped;
        else if (address >= offset(
                "REPORT_COUNT_BASE"
            ) && address < offset(
                "REPORT_COUNT_BASE"
            ) + 36)
          s_apb_prdata <= report_count[(address-offset("REPORT_COUNT_BASE"))/4];
        else if (address == offset(
                "MAX_LATENCY"
            ) || address == offset(
                "PAGES_IN_USE"
            ) || address == offset(
                "REPORTS_DISCARDED"
            ))
          s_apb_prdata <= 32'h0;
        else s_apb_prdata <= registers.exists(address) ? registers[address] : 32'h0;
      end
    end
  end

  // Keep the interrupt and the reference time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
      reference_taken <= 1'b0;
      frame_reference <= '0;
    end else begin
      irq_r <= (irq_status & register("IRQ_ENABLE")) != 0;
      if (i_frame_pulse && register("CONTROL") [0] && !reference_taken) begin
        reference_taken <= 1'b1;
        frame_reference <= i_sample_count;
      end
    end
  end

  // Drop samples of a carrier before its enabling rate change takes effect
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      samples_dropped   <= '0;
      first_number_seen <= 1'b0;
      for (int carrier = 0; carrier < 8; carrier++) carrier_frame_start[carrier] <= '0;
    end else if (s_axis_sample_tvalid && s_axis_sample_tready) begin
      logic [63:0] frame_start;
      frame_start = carrier_frame_start[s_axis_sample_tid];
      if (s_axis_sample_tuser[0]) begin
        if (!first_number_seen) begin
          first_number_seen <= 1'b1;
          first_number <= s_axis_sample_tuser[16:1];
          frame_start = frame_reference;
        end else
          frame_start = frame_reference + 64'(s_axis_sample_tuser[16:1] - first_number) *
              64'(register(
            "FRAME_PERIOD"
          ));
        carrier_frame_start[s_axis_sample_tid] <= frame_start;
      end
      if (frame_start < carrier_enable_time[s_axis_sample_tid])
        samples_dropped <= samples_dropped + 1;
    end
  end

  // Fetch one descriptor, write its rejection report, publish it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state <= FETCH_IDLE;
      descriptor_consumer <= '0;
      report_producer <= '0;
      for (int status = 0; status < 9; status++) report_count[status] <= '0;
      for (int carrier = 0; carrier < 8; carrier++) carrier_enable_time[carrier] <= '1;
      report_event <= 1'b0;
      read_error <= 1'b0;
      read_error_event <= 1'b0;
      write_error <= 1'b0;
      write_error_event <= 1'b0;
      read_valid <= 1'b0;
      write_address_valid <= 1'b0;
      write_valid <= 1'b0;
      m_axi_wlast <= 1'b0;
      beat <= 0;
    end else begin
      report_event <= 1'b0;
      read_error_event <= 1'b0;
      write_error_event <= 1'b0;
      case (state)
        FETCH_IDLE: begin
          if (register(
                  "DESC_PRODUCER"
              ) != descriptor_consumer && report_producer - register(
                  "REPORT_CONSUMER"
              ) <= ring_mask(
                  "REPORT"
              )) begin
            read_valid <= 1'b1;
            m_axi_araddr <= base("DESC") + 64'((descriptor_consumer & ring_mask("DESC")) << 5);
            state <= FETCH_ADDRESS;
          end
        end
        FETCH_ADDRESS:
        if (m_axi_arready) begin
          read_valid <= 1'b0;
          beat <= 0;
          state <= FETCH_DATA;
        end
        FETCH_DATA:
        if (m_axi_rvalid && m_axi_rresp != 2'b00) begin
          read_error <= 1'b1;
          read_error_event <= !read_error;
          state <= m_axi_rlast ? HALTED : FETCH_DATA;
        end else if (m_axi_rvalid && read_error) begin
          if (m_axi_rlast) state <= HALTED;
        end else if (m_axi_rvalid) begin
          if (beat == 0) descriptor[127:0] <= m_axi_rdata;
          else descriptor[255:128] <= m_axi_rdata;
          beat <= beat + 1;
          if (m_axi_rlast) begin
            write_address_valid <= 1'b1;
            m_axi_awaddr <= base("REPORT") + 64'((report_producer & ring_mask("REPORT")) << 5);
            state <= WRITE_ADDRESS;
          end
        end
        WRITE_ADDRESS:
        if (m_axi_awready) begin
          write_address_valid <= 1'b0;
          write_valid <= 1'b1;
          m_axi_wdata <= {
            32'h0,
            descriptor_consumer,
            16'h0,
            descriptor[31:16],
            8'h0,
            descriptor[15:8],
            descriptor[7:0] == 8'h02 ? 8'd8 : 8'd5,
            descriptor[7:0]
          };
          m_axi_wlast <= 1'b0;
          state <= WRITE_FIRST;
        end
        WRITE_FIRST:
        if (m_axi_wready) begin
          m_axi_wdata <= '0;
          m_axi_wlast <= 1'b1;
          state <= WRITE_SECOND;
        end
        WRITE_SECOND:
        if (m_axi_wready) begin
          write_valid <= 1'b0;
          m_axi_wlast <= 1'b0;
          state <= WRITE_RESPONSE;
        end
        WRITE_RESPONSE:
        if (m_axi_bvalid && m_axi_bresp != 2'b00) begin
          write_error <= 1'b1;
          write_error_event <= 1'b1;
          state <= HALTED;
        end else if (m_axi_bvalid) begin
          descriptor_consumer <= descriptor_consumer + 1;
          report_producer <= report_producer + 1;
          report_event <= 1'b1;
          if (descriptor[7:0] == 8'h02) begin
            report_count[8] <= report_count[8] + 1;
            if (descriptor[39:32] != 0 && descriptor[191:128] < carrier_enable_time[descriptor[10:8]])
              carrier_enable_time[descriptor[10:8]] <= descriptor[191:128];
          end else report_count[5] <= report_count[5] + 1;
          state <= FETCH_IDLE;
        end
        HALTED:  state <= HALTED;
        default: state <= FETCH_IDLE;
      endcase
    end
  end

endmodule
