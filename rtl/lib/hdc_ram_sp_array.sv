// Single-port RAM built from flops or from tiled one-port SRAM macros.

`include "hdc_assert.svh"

module hdc_ram_sp_array #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  if (DEPTH * WIDTH <= hdc_ram_pkg::FLOP_MAX_BITS) begin : gen_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        memory_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= memory_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    // TILING
    localparam int unsigned MACRO = hdc_ram_pkg::best_sp_macro(DEPTH, WIDTH);
    localparam hdc_ram_pkg::macro_t SHAPE = hdc_ram_pkg::SP_MACRO[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(SHAPE.depth);
    localparam int unsigned MACRO_W = SHAPE.width;
    localparam int unsigned ROWS = hdc_ram_pkg::tiles(DEPTH, SHAPE.depth);
    localparam int unsigned COLUMNS = hdc_ram_pkg::tiles(WIDTH, SHAPE.width);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row_q;
    logic [COLUMNS*MACRO_W-1:0] wdata_wide;
    logic [ROWS-1:0][COLUMNS*MACRO_W-1:0] rdata_rows;

    if (ROWS > 1) begin : gen_row_select
      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
      assign row = addr_i[ADDR_W-1:MACRO_ADDR_W];
    end else begin : gen_one_row
      assign macro_addr = MACRO_ADDR_W'(addr_i);
      assign row = '0;
    end

    assign wdata_wide = (COLUMNS * MACRO_W)'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : gen_row
      logic enable;

      assign enable = req_i && (row == ROW_W'(tile_row));

      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        logic [MACRO_W-1:0] tile_wdata;
        logic [MACRO_W-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[column*MACRO_W+:MACRO_W];
        assign rdata_rows[tile_row][column*MACRO_W+:MACRO_W] = tile_rdata;

        case (MACRO)
          0: begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          8: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : gen_none
            `HDC_ASSERT_INIT(macro_known_a, 1'b0)
          end
        endcase
      end
    end

    logic [COLUMNS*MACRO_W-1:0] read_line;
    logic unused_padding;

    if (ROWS > 1) begin : gen_read_mux
      assign read_line = rdata_rows[read_row_q];
    end else begin : gen_read_one
      logic unused_read_row;
      assign read_line = rdata_rows[0];
      assign unused_read_row = ^read_row_q;
    end
    assign rdata_o = read_line[WIDTH-1:0];
    assign unused_padding = ^read_line;

    `HDC_ASSERT_INIT(address_split_a, ROWS == 1 || ADDR_W - MACRO_ADDR_W == ROW_W)

  end

  `HDC_ASSERT_INIT(shape_a, DEPTH >= 2 && WIDTH >= 1)

endmodule
