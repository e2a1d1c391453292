// Pool banks and read arbiter

module pbd_pool_banks
  import pbd_pkg::*;
  import pbd_ingest_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_write_valid,
    input bank_t      i_write_bank,
    input bank_addr_t i_write_address,
    input pool_data_t i_write_data,

    input  logic          i_request_valid[READ_PORTS],
    input  bank_request_t i_request      [READ_PORTS],
    output logic          o_grant        [READ_PORTS],

    output logic       o_data_valid[READ_PORTS],
    output pool_data_t o_data      [READ_PORTS]
);

  typedef struct packed {
    logic valid;
    logic [PORT_W-1:0] port;
  } read_tag_t;

  logic [PORT_W-1:0] last_r[POOL_BANKS];
  logic bank_read[POOL_BANKS];
  logic [PORT_W-1:0] bank_port[POOL_BANKS];
  logic bank_enable[POOL_BANKS];
  logic bank_write[POOL_BANKS];
  bank_addr_t bank_address[POOL_BANKS];
  pool_data_t bank_data[POOL_BANKS];
  read_tag_t tag1_r[POOL_BANKS];
  read_tag_t tag2_r[POOL_BANKS];
  logic data_valid_r[READ_PORTS];
  pool_data_t data_r[READ_PORTS];

  // Grant each bank to the write, else round robin over the ports
  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      o_grant[p] = 1'b0;
    end
    for (int b = 0; b < POOL_BANKS; b++) begin
      bank_read[b]  = 1'b0;
      bank_port[b]  = '0;
      bank_write[b] = i_write_valid && (i_write_bank == bank_t'(b));
      for (int step = READ_PORTS; step >= 1; step--) begin
        int port;
        port = int'(last_r[b]) + step;
        if (port >= READ_PORTS) begin
          port = port - READ_PORTS;
        end
        if (i_request_valid[port] && i_request[port].bank == bank_t'(b)) begin
          bank_read[b] = !bank_write[b];
          bank_port[b] = PORT_W'(port);
        end
      end
      if (bank_read[b]) begin
        o_grant[bank_port[b]] = 1'b1;
      end
      bank_enable[b]  = bank_write[b] || bank_read[b];
      bank_address[b] = bank_write[b] ? i_write_address : i_request[bank_port[b]].address;
    end
  end

  // Track the owner of each read until its data returns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < POOL_BANKS; b++) begin
        last_r[b] <= PORT_W'(READ_PORTS - 1);
        tag1_r[b] <= '0;
        tag2_r[b] <= '0;
      end
    end else begin
      for (int b = 0; b < POOL_BANKS; b++) begin
        if (bank_read[b]) begin
          last_r[b] <= bank_port[b];
        end
        tag1_r[b] <= '{valid: bank_read[b], port: bank_port[b]};
        tag2_r[b] <= tag1_r[b];
      end
    end
  end

  for (genvar b = 0; b < POOL_BANKS; b++) begin : g_bank
    pbd_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(POOL_DATA_W)
    ) u_ram (
        .i_clk       (i_clk),
        .i_enable    (bank_enable[b]),
        .i_write     (bank_write[b]),
        .i_address   (bank_address[b]),
        .i_write_data(i_write_data),
        .o_read_data (bank_data[b])
    );
  end

  // Return each read to its port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < READ_PORTS; p++) begin
        data_valid_r[p] <= 1'b0;
      end
    end else begin
      for (int p = 0; p < READ_PORTS; p++) begin
        data_valid_r[p] <= 1'b0;
        for (int b = 0; b < POOL_BANKS; b++) begin
          if (tag2_r[b].valid && tag2_r[b].port == PORT_W'(p)) begin
            data_valid_r[p] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < READ_PORTS; p++) begin
      pool_data_t merged;
      merged = '0;
      for (int b = 0; b < POOL_BANKS; b++) begin
        if (tag2_r[b].valid && tag2_r[b].port == PORT_W'(p)) begin
          merged = merged | bank_data[b];
        end
      end
      data_r[p] <= merged;
    end
  end

  assign o_data_valid = data_valid_r;
  assign o_data = data_r;

`ifndef SYNTHESIS
  for (genvar p = 0; p < READ_PORTS; p++) begin : g_check
    logic [POOL_BANKS-1:0] returning;

    always_comb begin
      for (int b = 0; b < POOL_BANKS; b++) begin
        returning[b] = tag2_r[b].valid && tag2_r[b].port == PORT_W'(p);
      end
    end

    a_one_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(returning));

    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_grant[p] |-> i_request_valid[p] && !(i_write_valid && i_write_bank == i_request[p].bank));
  end
`endif

endmodule
