// AXI4 read slave holding the descriptor ring

module pbd_timeplan_tb_memory
  import pbd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  m_axi_arvalid,
    output logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_arid,
    input  logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input  logic [           7:0] m_axi_arlen,
    input  logic [           2:0] m_axi_arsize,
    input  logic [           1:0] m_axi_arburst,
    output logic                  m_axi_rvalid,
    input  logic                  m_axi_rready,
    output logic [  AXI_ID_W-1:0] m_axi_rid,
    output logic [AXI_DATA_W-1:0] m_axi_rdata,
    output logic [           1:0] m_axi_rresp,
    output logic                  m_axi_rlast
);

  typedef struct {
    longint unsigned address;
    int beats;
  } request_t;

  logic [AXI_DATA_W-1:0] words[longint unsigned];
  request_t requests[$];
  longint unsigned ring_base;
  int ring_bytes;
  longint unsigned error_address;
  bit error_armed;
  int arready_percent;
  int rvalid_percent;
  int descriptors_requested;
  int bursts_requested;
  int beat_in_burst;

  initial begin
    arready_percent = 70;
    rvalid_percent  = 70;
  end

  // Store one 16-byte word
  function automatic void write_word(input longint unsigned address,
                                     input logic [AXI_DATA_W-1:0] data);
    words[address>>4] = data;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_word(input longint unsigned address);
    if (words.exists(address >> 4)) return words[address>>4];
    return '0;
  endfunction

  // Accept and check read requests
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_axi_arready <= 1'b0;
      requests.delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        longint unsigned last_byte;
        last_byte = m_axi_araddr + 16 * (longint'(m_axi_arlen) + 1) - 1;
        if (m_axi_arsize != 3'd4) begin
          $display("ERROR: arsize %0d is not 16 bytes", m_axi_arsize);
          $fatal(1);
        end
        if (m_axi_arburst != 2'b01) begin
          $display("ERROR: arburst %0d is not INCR", m_axi_arburst);
          $fatal(1);
        end
        if (m_axi_arid != '0) begin
          $display("ERROR: arid %0d", m_axi_arid);
          $fatal(1);
        end
        if (m_axi_araddr[4:0] != '0 || m_axi_arlen[0] != 1'b1) begin
          begin
            $display("ERROR: read %h len %0d is not whole descriptors", m_axi_araddr, m_axi_arlen);
            $fatal(1);
          end
        end
        if ((m_axi_araddr >> 12) != (last_byte >> 12)) begin
          begin
            $display("ERROR: read %h len %0d crosses 4 KB", m_axi_araddr, m_axi_arlen);
            $fatal(1);
          end
        end
        if (m_axi_araddr < ring_base || last_byte >= ring_base + longint'(ring_bytes)) begin
          begin
            $display("ERROR: read %h len %0d leaves the ring", m_axi_araddr, m_axi_arlen);
            $fatal(1);
          end
        end
        requests.push_back('{address: m_axi_araddr, beats: int'(m_axi_arlen) + 1});
        descriptors_requested += (int'(m_axi_arlen) + 1) / 2;
        bursts_requested += 1;
      end
      m_axi_arready <= ($urandom_range(99) < arready_percent);
    end
  end

  // Return beats in order with random gaps
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_axi_rvalid  <= 1'b0;
      m_axi_rlast   <= 1'b0;
      m_axi_rresp   <= 2'b00;
      m_axi_rid     <= '0;
      beat_in_burst <= 0;
    end else begin
      if (!m_axi_rvalid || m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
        if (requests.size() != 0 && $urandom_range(99) < rvalid_percent) begin
          longint unsigned address;
          address = requests[0].address + 16 * beat_in_burst;
          m_axi_rvalid <= 1'b1;
          m_axi_rdata <= read_word(address);
          m_axi_rid <= '0;
          m_axi_rlast <= (beat_in_burst == requests[0].beats - 1);
          if (error_armed && address == error_address) begin
            m_axi_rresp <= 2'b10;
            error_armed <= 1'b0;
          end else begin
            m_axi_rresp <= 2'b00;
          end
          if (beat_in_burst == requests[0].beats - 1) begin
            beat_in_burst <= 0;
            void'(requests.pop_front());
          end else begin
            beat_in_burst <= beat_in_burst + 1;
          end
        end
      end
    end
  end

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arsize
  ) && $stable(
      m_axi_arburst
  ) && $stable(
      m_axi_arid
  ));

endmodule
