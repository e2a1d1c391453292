// One-read one-write RAM tiled from ASAP7 fakeregfile macros

module pbd_ram_1r1w_asap7 #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 1536,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_write_address,
    input  logic [ WIDTH-1:0] i_write_data,
    input  logic              i_read,
    input  logic [ADDR_W-1:0] i_read_address,
    output logic [ WIDTH-1:0] o_read_data
);

  // Deep memories use the 128-entry macro, the rest the 64-entry one
  localparam int MACRO_DEPTH = (DEPTH > 64) ? 128 : 64;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int WORD_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0] write_macro_address;
  logic [MACRO_ADDR_W-1:0] read_macro_address;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] read_row_r;
  logic [WORD_W-1:0] write_word;
  logic [WORD_W-1:0] row_data[ROWS];

  // Split the addresses into tile row and macro address
  if (ROWS > 1) begin : g_rows
    assign write_row = i_write_address[ADDR_W-1:MACRO_ADDR_W];
    assign read_row = i_read_address[ADDR_W-1:MACRO_ADDR_W];
    assign write_macro_address = i_write_address[MACRO_ADDR_W-1:0];
    assign read_macro_address = i_read_address[MACRO_ADDR_W-1:0];
  end else begin : g_one_row
    assign write_row = '0;
    assign read_row = '0;
    assign write_macro_address = MACRO_ADDR_W'(i_write_address);
    assign read_macro_address = MACRO_ADDR_W'(i_read_address);
  end

  assign write_word = WORD_W'(i_write_data);

  // Remember which row was read
  always_ff @(posedge i_clk) begin
    if (i_read) begin
      read_row_r <= read_row;
    end
  end

  assign o_read_data = row_data[read_row_r][WIDTH-1:0];

  // Place the tiles
  for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
    logic write_select;
    logic read_select;
    assign write_select = i_write && (write_row == ROW_W'(tile_row));
    assign read_select  = i_read && (read_row == ROW_W'(tile_row));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (MACRO_DEPTH == 128) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (write_select),
            .waddr_in (write_macro_address),
            .wdata_in (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (read_select),
            .raddr_in (read_macro_address),
            .rdata_out(row_data[tile_row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (write_select),
            .waddr_in (write_macro_address),
            .wdata_in (write_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (read_select),
            .raddr_in (read_macro_address),
            .rdata_out(row_data[tile_row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

endmodule
