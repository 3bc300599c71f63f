// Error log: records, per-class counters and the error interrupts.

`include "hdc_assert.svh"

module hdc_err_log
  import hdc_pkg::*;
#(
    parameter int unsigned SOURCES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input err_event_t [SOURCES-1:0] err_i,

    // Register access, offsets 0x180 to 0x1FC, decoded by the register block
    input  logic                  reg_sel_i,    // access phase of a transfer in the window
    input  logic                  reg_write_i,
    input  logic [           4:0] reg_word_i,   // word within the window
    input  logic [APB_DATA_W-1:0] reg_wdata_i,
    input  logic [           3:0] reg_strb_i,
    output logic [APB_DATA_W-1:0] reg_rdata_o,
    output logic                  reg_error_o,  // unmapped word or read-only write

    output logic irq_correctable_o,
    output logic irq_uncorrectable_o
);

  localparam int unsigned CLASSES = 4;
  localparam int unsigned TALLY_W = $clog2(SOURCES + 1);
  localparam int unsigned TOTAL_W = TALLY_W + 2;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [ERR_COUNT_W-1:0] count_t;
  typedef logic [TALLY_W-1:0] tally_t;

  // WORDS OF THE WINDOW
  localparam logic [4:0] WORD_STATUS = 5'd0;
  localparam logic [4:0] WORD_IRQ_ENABLE = 5'd1;
  localparam logic [4:0] WORD_COUNT_CORR = 5'd2;
  localparam logic [4:0] WORD_COUNT_UNCORR = 5'd3;
  localparam logic [4:0] WORD_COUNT_FATAL = 5'd4;
  localparam logic [4:0] WORD_COUNT_POISON = 5'd5;
  localparam logic [4:0] WORD_FIRST_INFO = 5'd8;
  localparam logic [4:0] WORD_FIRST_ADDR_LO = 5'd9;
  localparam logic [4:0] WORD_FIRST_ADDR_HI = 5'd10;
  localparam logic [4:0] WORD_LAST_INFO = 5'd12;
  localparam logic [4:0] WORD_LAST_ADDR_LO = 5'd13;
  localparam logic [4:0] WORD_LAST_ADDR_HI = 5'd14;

  localparam int unsigned INFO_VALID = 31;

  // STAGE 1, INPUT REGISTERS
  err_event_t [SOURCES-1:0] event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= err_i;
    end
  end

  // STAGE 2, TALLY AND PICK
  // The first record takes the lowest-numbered event of the cycle and the
  // last record the highest-numbered one, so two events in one cycle land in
  // different records.
  tally_t [CLASSES-1:0] tally;
  err_event_t low_pick;
  err_event_t high_pick;

  always_comb begin
    tally = '0;
    for (int source = 0; source < int'(SOURCES); source++) begin
      for (int cls = 0; cls < int'(CLASSES); cls++) begin
        if (event_q[source].valid && event_q[source].cls == err_class_e'(cls)) begin
          tally[cls] = tally[cls] + tally_t'(1);
        end
      end
    end
  end

  always_comb begin
    low_pick = '0;
    for (int source = int'(SOURCES) - 1; source >= 0; source--) begin
      if (event_q[source].valid) low_pick = event_q[source];
    end
  end

  always_comb begin
    high_pick = '0;
    for (int source = 0; source < int'(SOURCES); source++) begin
      if (event_q[source].valid) high_pick = event_q[source];
    end
  end

  tally_t [CLASSES-1:0] tally_q;
  err_event_t low_q;
  err_event_t high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tally_q <= '0;
      low_q   <= '0;
      high_q  <= '0;
    end else begin
      tally_q <= tally;
      low_q   <= low_pick;
      high_q  <= high_pick;
    end
  end

  logic [TOTAL_W-1:0] total;
  logic arrived;
  logic several;

  assign total = TOTAL_W'(tally_q[0]) + TOTAL_W'(tally_q[1]) + TOTAL_W'(tally_q[2]) +
      TOTAL_W'(tally_q[3]);
  assign arrived = low_q.valid;
  assign several = total > TOTAL_W'(1);

  // REGISTER WRITES
  word_t byte_mask;
  logic  write;

  for (genvar lane = 0; lane < APB_DATA_W / 8; lane++) begin : gen_lane
    assign byte_mask[lane*8+:8] = {8{reg_strb_i[lane]}};
  end

  assign write = reg_sel_i && reg_write_i;

  word_t write_ones;
  assign write_ones = reg_wdata_i & byte_mask;

  // STAGE 3, STATE
  logic [CLASSES-1:0] status_q;
  logic [CLASSES-1:0] enable_q;
  count_t [CLASSES-1:0] count_q;
  err_event_t first_q;
  logic first_overflow_q;
  err_event_t last_q;

  // Status bits, an event wins over a clear in the same cycle
  logic [CLASSES-1:0] status_clear;
  logic [CLASSES-1:0] status_set;

  assign status_clear = (write && reg_word_i == WORD_STATUS) ? write_ones[CLASSES-1:0] : '0;

  for (genvar cls = 0; cls < CLASSES; cls++) begin : gen_class
    assign status_set[cls] = tally_q[cls] != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
    end else if (write && reg_word_i == WORD_IRQ_ENABLE && reg_strb_i[0]) begin
      enable_q <= reg_wdata_i[CLASSES-1:0];
    end
  end

  // Counters, cleared per written byte, then the events of the cycle added
  // The four results of a byte clear are formed from the registers alone, and the register write
  // only picks one of them, because the write decode arrives late from the bus. A cleared low
  // byte takes the tally with no carry, since a tally never exceeds one byte.
  localparam int unsigned BYTE_W = 8;

  count_t [CLASSES-1:0] count_d;

  always_comb begin
    for (int cls = 0; cls < int'(CLASSES); cls++) begin
      logic [ERR_COUNT_W:0] full_sum;
      logic [BYTE_W:0] low_sum;
      count_t kept_all;
      count_t kept_high;
      count_t kept_low;
      count_t kept_none;
      logic [1:0] clear_lane;

      full_sum = {1'b0, count_q[cls]} + (ERR_COUNT_W + 1)'(tally_q[cls]);
      low_sum = {1'b0, count_q[cls][BYTE_W-1:0]} + (BYTE_W + 1)'(tally_q[cls]);
      kept_all = full_sum[ERR_COUNT_W] ? '1 : full_sum[ERR_COUNT_W-1:0];
      kept_low = {(ERR_COUNT_W - BYTE_W)'(low_sum[BYTE_W]), low_sum[BYTE_W-1:0]};
      kept_high = {count_q[cls][ERR_COUNT_W-1:BYTE_W], BYTE_W'(tally_q[cls])};
      kept_none = count_t'(tally_q[cls]);

      clear_lane = (write && reg_word_i == WORD_COUNT_CORR + 5'(cls)) ? reg_strb_i[1:0] : 2'b00;
      unique case (clear_lane)
        2'b00:   count_d[cls] = kept_all;
        2'b01:   count_d[cls] = kept_high;
        2'b10:   count_d[cls] = kept_low;
        default: count_d[cls] = kept_none;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Records
  logic first_clear;
  logic last_clear;
  logic first_held;

  assign first_clear = write && reg_word_i == WORD_FIRST_INFO && write_ones[INFO_VALID];
  assign last_clear  = write && reg_word_i == WORD_LAST_INFO && write_ones[INFO_VALID];
  assign first_held  = first_q.valid && !first_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      first_overflow_q <= 1'b0;
    end else if (arrived && !first_held) begin
      first_q <= low_q;
      first_overflow_q <= several;
    end else if (arrived) begin
      first_overflow_q <= 1'b1;
    end else if (first_clear) begin
      first_q.valid <= 1'b0;
      first_overflow_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (arrived) begin
      last_q <= high_q;
    end else if (last_clear) begin
      last_q.valid <= 1'b0;
    end
  end

  // REGISTER READS
  word_t first_info;
  word_t last_info;
  word_t first_addr_lo;
  word_t first_addr_hi;
  word_t last_addr_lo;
  word_t last_addr_hi;

  assign first_info = {
    first_q.valid,
    first_overflow_q,
    4'd0,
    first_q.cls,
    4'd0,
    first_q.src,
    4'd0,
    first_q.unit,
    first_q.syndrome
  };
  assign last_info = {
    last_q.valid, 5'd0, last_q.cls, 4'd0, last_q.src, 4'd0, last_q.unit, last_q.syndrome
  };
  assign first_addr_lo = {first_q.addr[APB_DATA_W-LINE_OFFSET_W-1:0], LINE_OFFSET_W'(0)};
  assign first_addr_hi = word_t'(first_q.addr[LINE_ADDR_W-1:APB_DATA_W-LINE_OFFSET_W]);
  assign last_addr_lo = {last_q.addr[APB_DATA_W-LINE_OFFSET_W-1:0], LINE_OFFSET_W'(0)};
  assign last_addr_hi = word_t'(last_q.addr[LINE_ADDR_W-1:APB_DATA_W-LINE_OFFSET_W]);

  logic  mapped;
  logic  read_only;
  word_t read_data;

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    read_data = '0;
    unique case (reg_word_i)
      WORD_STATUS: read_data = word_t'(status_q);
      WORD_IRQ_ENABLE: read_data = word_t'(enable_q);
      WORD_COUNT_CORR: read_data = word_t'(count_q[ERR_CORRECTABLE]);
      WORD_COUNT_UNCORR: read_data = word_t'(count_q[ERR_UNCORRECTABLE]);
      WORD_COUNT_FATAL: read_data = word_t'(count_q[ERR_FATAL]);
      WORD_COUNT_POISON: read_data = word_t'(count_q[ERR_POISON_IN]);
      WORD_FIRST_INFO: read_data = first_info;
      WORD_FIRST_ADDR_LO: begin
        read_only = 1'b1;
        read_data = first_addr_lo;
      end
      WORD_FIRST_ADDR_HI: begin
        read_only = 1'b1;
        read_data = first_addr_hi;
      end
      WORD_LAST_INFO: read_data = last_info;
      WORD_LAST_ADDR_LO: begin
        read_only = 1'b1;
        read_data = last_addr_lo;
      end
      WORD_LAST_ADDR_HI: begin
        read_only = 1'b1;
        read_data = last_addr_hi;
      end
      default: mapped = 1'b0;
    endcase
  end

  assign reg_rdata_o = (reg_sel_i && !reg_write_i && mapped) ? read_data : '0;
  assign reg_error_o = reg_sel_i && (!mapped || (reg_write_i && read_only));

  // INTERRUPTS
  assign irq_correctable_o = status_q[ERR_CORRECTABLE] && enable_q[ERR_CORRECTABLE];
  assign irq_uncorrectable_o = status_q[ERR_UNCORRECTABLE] && enable_q[ERR_UNCORRECTABLE];

  logic unused_inputs;
  assign unused_inputs = ^write_ones[INFO_VALID-1:CLASSES];

  // CHECKS
  logic [SOURCES-1:0] input_valid;

  for (genvar source = 0; source < SOURCES; source++) begin : gen_input_valid
    assign input_valid[source] = err_i[source].valid;
  end

  `HDC_ASSERT_KNOWN(select_known_a, reg_sel_i)
  `HDC_ASSERT_KNOWN(event_valid_known_a, input_valid)
  `HDC_ASSERT(one_pick_for_one_event_a, (arrived && !several) |-> (low_q == high_q))
  `HDC_ASSERT(count_never_falls_a, !$past(write) |-> (count_q[0] >= $past(count_q[0])
                                   && count_q[1] >= $past(count_q[1]) && count_q[2] >= $past
                                   (count_q[2]) && count_q[3] >= $past(count_q[3])))
  `HDC_ASSERT(first_kept_a, ($past(first_q.valid) && !$past(first_clear)) |-> $stable(first_q))
  `HDC_ASSERT(overflow_needs_record_a, first_overflow_q |-> first_q.valid)
  `HDC_ASSERT(status_follows_events_a, (status_q & $past(status_set)) == $past(status_set))
  `HDC_ASSERT_INIT(sources_fit_a, SOURCES >= 1 && SOURCES < 64)
  `HDC_ASSERT_INIT(count_two_bytes_a, ERR_COUNT_W == 2 * BYTE_W && TALLY_W <= BYTE_W)

endmodule
