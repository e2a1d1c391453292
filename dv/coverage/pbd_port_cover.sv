// Test plan cover points at the ports of the instance

module pbd_port_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       s_axis_sample_tvalid,
    input logic       m_axi_arvalid,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic [1:0] m_axi_rresp,
    input logic       m_axi_awvalid,
    input logic       m_axi_wvalid,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic [1:0] m_axi_bresp,
    input logic       m_axis_payload_tvalid,
    input logic       m_axis_payload_tready,
    input logic       s_apb_psel
);

  // Reset with transfers in flight, and an access in the first cycle after it
  c_reset_with_read :
  cover property (@(posedge i_clk) !i_rst_n && $past(i_rst_n && (m_axi_arvalid || m_axi_rvalid)));
  c_reset_with_write :
  cover property (@(posedge i_clk) !i_rst_n && $past(
      i_rst_n && (m_axi_awvalid || m_axi_wvalid || m_axi_bvalid)
  ));
  c_reset_with_samples :
  cover property (@(posedge i_clk) !i_rst_n && $past(i_rst_n && s_axis_sample_tvalid));
  c_access_after_reset :
  cover property (@(posedge i_clk) i_rst_n && $past(!i_rst_n) && s_apb_psel);

  // Link errors and payload back-pressure
  c_descriptor_read_error :
  cover property (@(posedge i_clk) i_rst_n && m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);
  c_report_write_error :
  cover property (@(posedge i_clk) i_rst_n && m_axi_bvalid && m_axi_bready && m_axi_bresp[1]);
  c_payload_backpressure :
  cover property (@(posedge i_clk) i_rst_n && m_axis_payload_tvalid && !m_axis_payload_tready);

endmodule
