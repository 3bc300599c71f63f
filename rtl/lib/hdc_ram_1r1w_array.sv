// Two-port RAM built from flops or from tiled register-file macros.

`include "hdc_assert.svh"

module hdc_ram_1r1w_array #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  if (DEPTH * WIDTH <= hdc_ram_pkg::FLOP_MAX_BITS) begin : gen_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= memory_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    // TILING
    localparam int unsigned MACRO = hdc_ram_pkg::best_rf_macro(DEPTH, WIDTH);
    localparam hdc_ram_pkg::macro_t SHAPE = hdc_ram_pkg::RF_MACRO[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(SHAPE.depth);
    localparam int unsigned MACRO_W = SHAPE.width;
    localparam int unsigned ROWS = hdc_ram_pkg::tiles(DEPTH, SHAPE.depth);
    localparam int unsigned COLUMNS = hdc_ram_pkg::tiles(WIDTH, SHAPE.width);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROWS-1:0] read_enable;
    logic [ROWS-1:0] read_select_q;  // row group read last, one-hot
    logic [COLUMNS*MACRO_W-1:0] wdata_wide;
    logic [ROWS-1:0][COLUMNS*MACRO_W-1:0] rdata_rows;

    if (ROWS > 1) begin : gen_row_select
      assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
      assign read_row = raddr_i[ADDR_W-1:MACRO_ADDR_W];
      assign write_row = waddr_i[ADDR_W-1:MACRO_ADDR_W];
    end else begin : gen_one_row
      assign macro_raddr = MACRO_ADDR_W'(raddr_i);
      assign macro_waddr = MACRO_ADDR_W'(waddr_i);
      assign read_row = '0;
      assign write_row = '0;
    end

    assign wdata_wide = (COLUMNS * MACRO_W)'(wdata_i);

    // The row group is kept one-hot from the macros' own read enables, so the output select
    // never reads past the last group when the row count is not a power of two.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_select_q <= read_enable;
      end
    end

    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : gen_row
      logic write_enable;

      assign read_enable[tile_row] = re_i && (read_row == ROW_W'(tile_row));
      assign write_enable = we_i && (write_row == ROW_W'(tile_row));

      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        logic [MACRO_W-1:0] tile_wdata;
        logic [MACRO_W-1:0] tile_rdata;

        assign tile_wdata = wdata_wide[column*MACRO_W+:MACRO_W];
        assign rdata_rows[tile_row][column*MACRO_W+:MACRO_W] = tile_rdata;

        case (MACRO)
          0: begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable[tile_row]),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable[tile_row]),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          2: begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable[tile_row]),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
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
      always_comb begin
        read_line = '0;
        for (int unsigned tile_row = 0; tile_row < ROWS; tile_row++) begin
          read_line = read_line | ({(COLUMNS * MACRO_W) {read_select_q[tile_row]}} &
                                   rdata_rows[tile_row]);
        end
      end
    end else begin : gen_read_one
      logic unused_read_select;
      assign read_line = rdata_rows[0];
      assign unused_read_select = ^read_select_q;
    end
    assign rdata_o = read_line[WIDTH-1:0];
    assign unused_padding = ^read_line;

    `HDC_ASSERT_INIT(address_split_a, ROWS == 1 || ADDR_W - MACRO_ADDR_W == ROW_W)

  end

  `HDC_ASSERT_INIT(shape_a, DEPTH >= 2 && WIDTH >= 1)

endmodule
