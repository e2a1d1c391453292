// Single-port RAM tiled from ASAP7 fakeram macros

module pbd_ram_sp_asap7 #(
    parameter  int DEPTH  = 2048,
    parameter  int WIDTH  = 96,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_address,
    input  logic [ WIDTH-1:0] i_write_data,
    output logic [ WIDTH-1:0] o_read_data
);

  localparam int CANDIDATES = 9;

  function automatic int macro_depth(input int index);
    case (index)
      0: return 2048;
      1, 2, 3: return 256;
      4: return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int macro_width(input int index);
    case (index)
      0: return 39;
      1: return 256;
      2: return 34;
      3: return 32;
      4: return 64;
      5: return 256;
      6: return 28;
      7: return 25;
      default: return 21;
    endcase
  endfunction

  // Each macro instance is charged as 16K bits of periphery and routing, so a wide array is
  // not split into dozens of narrow macros to save a few bits.
  localparam longint MACRO_OVERHEAD_BITS = 16384;

  // Choose the cheapest tiling
  function automatic int choose_macro();
    int best = 0;
    longint best_cost = 64'h7fff_ffff_ffff;
    for (int index = 0; index < CANDIDATES; index++) begin
      longint depth = longint'(macro_depth(index));
      longint width = longint'(macro_width(index));
      longint rows = (longint'(DEPTH) + depth - 1) / depth;
      longint columns = (longint'(WIDTH) + width - 1) / width;
      longint cost = rows * columns * (depth * width + MACRO_OVERHEAD_BITS);
      if (cost < best_cost) begin
        best = index;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int MACRO = choose_macro();
  localparam int MACRO_DEPTH = macro_depth(MACRO);
  localparam int MACRO_WIDTH = macro_width(MACRO);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int WORD_W = COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0] macro_address;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] read_row_r;
  logic [WORD_W-1:0] write_word;
  logic [WORD_W-1:0] row_data[ROWS];

  // Split the address into tile row and macro address
  if (ROWS > 1) begin : g_rows
    assign row = i_address[ADDR_W-1:MACRO_ADDR_W];
    assign macro_address = i_address[MACRO_ADDR_W-1:0];
  end else begin : g_one_row
    assign row = '0;
    assign macro_address = MACRO_ADDR_W'(i_address);
  end

  assign write_word = WORD_W'(i_write_data);

  // Remember which row was read
  always_ff @(posedge i_clk) begin
    if (i_enable && !i_write) begin
      read_row_r <= row;
    end
  end

  assign o_read_data = row_data[read_row_r][WIDTH-1:0];

  // Place the tiles
  for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
    logic select;
    assign select = i_enable && (row == ROW_W'(tile_row));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      logic [MACRO_WIDTH-1:0] write_slice;
      logic [MACRO_WIDTH-1:0] read_slice;
      assign write_slice = write_word[column*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_data[tile_row][column*MACRO_WIDTH+:MACRO_WIDTH] = read_slice;

      case (MACRO)
        0: begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(macro_address),
              .wd_in  (write_slice),
              .rd_out (read_slice)
          );
        end
        1: begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(macro_address),
              .wd_in  (write_slice),
              .rd_out (read_slice)
          );
        end
        2: begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(macro_address),
              .wd_in  (write_slice),
              .rd_out (read_slice)
          );
        end
        3: begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(macro_address),
              .wd_in  (write_slice),
              .rd_out (read_slice)
          );
        end
        4: begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(macro_address),
              .wd_in  (write_slice),
              .rd_out (read_slice)
          );
        end
        5: begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(macro_address),
              .wd_in  (write_slice),
              .rd_out (read_slice)
          );
        end
        6: begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(macro_address),
              .wd_in  (write_slice),
              .rd_out (read_slice)
          );
        end
        7: begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(macro_address),
              .wd_in  (write_slice),
              .rd_out (read_slice)
          );
        end
        default:
        begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (i_clk),
              .ce_in  (select),
              .we_in  (i_write),
              .addr_in(macro_address),
              .wd_in  (write_slice),
              .rd_out (read_slice)
          );
        end
      endcase
    end
  end

endmodule
