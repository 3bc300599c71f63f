// RAM wrappers at the shapes the block uses, on shared buses.

module tb_ram #(
    localparam int unsigned SP_COUNT = 7,
    localparam int unsigned RF_COUNT = 6,
    localparam int unsigned ADDR_W = 11,
    localparam int unsigned SP_W = 688,
    localparam int unsigned RF_W = 641
) (
    input logic clk_i,

    input  logic [SP_COUNT-1:0]           sp_req_i,
    input  logic                          sp_we_i,
    input  logic [  ADDR_W-1:0]           sp_addr_i,
    input  logic [    SP_W-1:0]           sp_wdata_i,
    output logic [SP_COUNT-1:0][SP_W-1:0] sp_rdata_o,

    input  logic [RF_COUNT-1:0]           rf_re_i,
    input  logic [  ADDR_W-1:0]           rf_raddr_i,
    input  logic [RF_COUNT-1:0]           rf_we_i,
    input  logic [  ADDR_W-1:0]           rf_waddr_i,
    input  logic [    RF_W-1:0]           rf_wdata_i,
    output logic [RF_COUNT-1:0][RF_W-1:0] rf_rdata_o
);

  // tag large, tag small, data large, data small, bias large, bias small, flops
  localparam int unsigned SP_DEPTH[SP_COUNT] = '{128, 128, 2048, 1024, 1024, 256, 16};
  localparam int unsigned SP_WIDTH[SP_COUNT] = '{688, 360, 576, 576, 93, 95, 40};

  // reorder buffer, write line buffer, victim data large, victim data small, receive pool,
  // device memory returns large (three row groups of macros)
  localparam int unsigned RF_DEPTH[RF_COUNT] = '{64, 32, 16, 4, 32, 272};
  localparam int unsigned RF_WIDTH[RF_COUNT] = '{577, 641, 577, 577, 577, 521};

  for (genvar index = 0; index < SP_COUNT; index++) begin : gen_sp
    localparam int unsigned DEPTH = SP_DEPTH[index];
    localparam int unsigned WIDTH = SP_WIDTH[index];
    localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);

    logic [WIDTH-1:0] rdata;

    hdc_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (sp_req_i[index]),
        .we_i   (sp_we_i),
        .addr_i (sp_addr_i[RAM_ADDR_W-1:0]),
        .wdata_i(sp_wdata_i[WIDTH-1:0]),
        .rdata_o(rdata)
    );

    assign sp_rdata_o[index] = SP_W'(rdata);
  end

  for (genvar index = 0; index < RF_COUNT; index++) begin : gen_rf
    localparam int unsigned DEPTH = RF_DEPTH[index];
    localparam int unsigned WIDTH = RF_WIDTH[index];
    localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);

    logic [WIDTH-1:0] rdata;

    hdc_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (rf_re_i[index]),
        .raddr_i(rf_raddr_i[RAM_ADDR_W-1:0]),
        .rdata_o(rdata),
        .we_i   (rf_we_i[index]),
        .waddr_i(rf_waddr_i[RAM_ADDR_W-1:0]),
        .wdata_i(rf_wdata_i[WIDTH-1:0])
    );

    assign rf_rdata_o[index] = RF_W'(rdata);
  end

endmodule
