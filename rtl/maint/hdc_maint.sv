// Maintenance engine: register flush and invalidate, flip passes and the patrol scrubber.

`include "hdc_assert.svh"

module hdc_maint
  import hdc_pkg::*;
#(
    parameter hdc_cfg_pkg::hdc_cfg_t CFG = hdc_cfg_pkg::CFG_LARGE,
    localparam int unsigned BANKS = CFG.banks,
    localparam int unsigned VB_ENTRIES = CFG.dirty_victims + CFG.clean_notices
) (
    input logic     clk_i,
    input logic     rst_ni,
    input csr_cfg_t csr_i,
    input logic     enable_i,

    // Register commands
    input  logic       start_i,
    input  maint_cmd_t cmd_i,
    output logic       busy_o,
    output logic       done_o,   // one cycle, the command has finished

    // Flip sequencer
    input  logic       flip_pass_valid_i,
    output logic       flip_pass_ready_o,
    input  flip_pass_t flip_pass_i,
    output logic       flip_pass_done_o,

    // Banks, one pass in flight per bank
    output logic            [     BANKS-1:0] bank_valid_o,
    input  logic            [     BANKS-1:0] bank_ready_i,
    output bank_maint_req_t [     BANKS-1:0] bank_o,
    input  logic            [     BANKS-1:0] bank_done_i,
    input  vb_view_t        [VB_ENTRIES-1:0] vb_view_i
);

  localparam int unsigned BANK_BITS = CFG.bank_bits;
  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned SETS = CFG.sets_per_bank;
  localparam int unsigned PAGE_LINE_W = PAGE_OFFSET_W - LINE_OFFSET_W;
  localparam int unsigned ROW_W = LINE_ADDR_W - BANK_BITS + 1;  // one bit above the line space
  localparam int unsigned ROW_LOW_W = ROW_W / 2;
  localparam int unsigned CURSOR_W = LINE_ADDR_W + 1;

  localparam int unsigned SCRUB_OWED_W = 2;
  localparam int unsigned CURSOR_LOW_W = CURSOR_W / 2;

  localparam way_idx_t LAST_WAY = way_idx_t'(WAYS - 1);
  localparam set_idx_t LAST_SET = set_idx_t'(SETS - 1);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [CURSOR_W-1:0] cursor_t;
  typedef logic [PAGE_LINE_W:0] page_cursor_t;  // top bit set once the page is walked
  typedef logic [BANK_BITS-1:0] bank_sel_t;

  // Line order compared in two halves, so the carry chain is half as long as the address
  function automatic logic cursor_below(cursor_t a, cursor_t b);
    logic high_below;
    logic high_equal;
    logic low_below;
    high_below = a[CURSOR_W-1:CURSOR_LOW_W] < b[CURSOR_W-1:CURSOR_LOW_W];
    high_equal = a[CURSOR_W-1:CURSOR_LOW_W] == b[CURSOR_W-1:CURSOR_LOW_W];
    low_below  = a[CURSOR_LOW_W-1:0] < b[CURSOR_LOW_W-1:0];
    return high_below || (high_equal && low_below);
  endfunction

  typedef enum logic [1:0] {
    PASS_COMMAND = 2'd0,
    PASS_FLIP    = 2'd1,
    PASS_SCRUB   = 2'd2
  } pass_kind_e;

  // COMMAND STATE
  logic busy_q;
  logic whole_q;
  maint_op_e command_op_q;
  line_addr_t base_q;
  line_limit_t limit_q;

  // FLIP STATE
  logic flip_active_q;
  maint_op_e flip_op_q;
  page_addr_t flip_page_q;

  // SCRUB TIMER
  logic scrub_run;
  logic scrub_tick;
  logic [31:0] scrub_count_q;

  assign scrub_run  = csr_i.scrub_en && csr_i.scrub_interval != '0;
  assign scrub_tick = scrub_run && (scrub_count_q + 32'd1 >= csr_i.scrub_interval);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_count_q <= '0;
    end else if (!scrub_run || scrub_tick) begin
      scrub_count_q <= '0;
    end else begin
      scrub_count_q <= scrub_count_q + 32'd1;
    end
  end

  // PER-BANK WALKERS
  logic [BANKS-1:0] command_left;  // the bank has command passes still to issue
  logic [BANKS-1:0] flip_left;
  logic [BANKS-1:0] command_outstanding;
  logic [BANKS-1:0] flip_outstanding;
  logic start;
  logic flip_accept;

  assign start = start_i && !busy_q;
  assign flip_accept = flip_pass_valid_i && flip_pass_ready_o;

  // RANGE SETUP
  // Every cursor takes the base row in the first cycle after the start, and the cursors of the
  // banks whose first line lies above the base step once in the third, when the registered
  // increment has caught up. The registered limit compare below sees the first row in the
  // fourth. No command pass is chosen in those cycles.
  logic setup_q;
  logic setup_first_q;
  logic setup_second_q;
  logic setup_third_q;
  row_t base_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_first_q <= 1'b0;
      setup_second_q <= 1'b0;
      setup_third_q <= 1'b0;
      setup_q <= 1'b0;
    end else begin
      setup_first_q <= start;
      setup_second_q <= setup_first_q;
      setup_third_q <= setup_second_q;
      setup_q <= start || setup_first_q || setup_second_q || setup_third_q;
    end
  end

  assign base_row = {1'b0, base_q[LINE_ADDR_W-1:BANK_BITS]};

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    localparam bank_sel_t BANK_SEL = bank_sel_t'(bank);

    // Pass register
    logic valid_q;
    logic inflight_q;
    pass_kind_e kind_q;  // of the pass in the register
    pass_kind_e flight_kind_q;  // of the pass in flight
    bank_maint_req_t pass_q;
    logic free;
    logic load;
    logic shown;
    logic take;
    logic drop;

    // Range cursor, the bank's lines of [base, limit) in ascending order
    row_t row_q;
    logic row_carry_q;  // low half of the row all ones
    row_t row_next_q;  // row plus one, a cycle behind the row
    logic row_next_carry_q;
    logic row_step;
    cursor_t cursor;
    logic range_left_q;  // cursor below the limit, a cycle late

    // Whole-cache cursor
    set_idx_t whole_set_q;
    way_idx_t whole_way_q;
    logic whole_left_q;

    // Flip cursor, the bank's lines of the page
    page_cursor_t flip_line_q;

    // Scrub cursor and request
    set_idx_t scrub_set_q;
    way_idx_t scrub_way_q;
    logic [SCRUB_OWED_W-1:0] scrub_owed_q;  // ticks not yet served, saturating

    logic pick_flip;
    logic pick_command;
    logic pick_scrub;

    assign cursor = {row_q, BANK_SEL};
    assign command_left[bank] = busy_q && (whole_q ? whole_left_q : (!setup_q && range_left_q));
    assign flip_left[bank] = flip_active_q && !flip_line_q[PAGE_LINE_W];

    // The next pass is chosen while the current one is in flight and shown
    // from the cycle of its done pulse, so the bank loses no cycle between
    // passes. A chosen scrub pass that is not yet shown gives way to flip and
    // command passes, and to a stopped patrol.
    assign free = !valid_q && enable_i;
    assign pick_flip = flip_left[bank];
    assign pick_command = !pick_flip && command_left[bank];
    assign pick_scrub = !pick_flip && !pick_command && scrub_owed_q != '0;
    assign load = free && (pick_flip || pick_command || pick_scrub);
    assign shown = valid_q && (!inflight_q || bank_done_i[bank]);
    assign take = shown && bank_ready_i[bank];
    assign drop = valid_q && !shown && kind_q == PASS_SCRUB &&
        (!scrub_run || flip_left[bank] || command_left[bank]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
        inflight_q <= 1'b0;
        kind_q <= PASS_COMMAND;
        flight_kind_q <= PASS_COMMAND;
        pass_q <= '0;
      end else begin
        if (take) begin
          valid_q <= 1'b0;
          inflight_q <= 1'b1;
          flight_kind_q <= kind_q;
        end else if (bank_done_i[bank]) begin
          inflight_q <= 1'b0;
        end

        if (drop) valid_q <= 1'b0;

        if (load) begin
          valid_q <= 1'b1;
          pass_q  <= '0;
          if (pick_flip) begin
            kind_q <= PASS_FLIP;
            pass_q.op <= flip_op_q;
            pass_q.flip <= 1'b1;
            pass_q.addr <= {flip_page_q, flip_line_q[PAGE_LINE_W-1:0]};
          end else if (pick_command) begin
            kind_q <= PASS_COMMAND;
            pass_q.op <= command_op_q;
            pass_q.by_way <= whole_q;
            pass_q.set <= whole_set_q;
            pass_q.way <= whole_way_q;
            pass_q.addr <= whole_q ? '0 : cursor[LINE_ADDR_W-1:0];
          end else begin
            kind_q <= PASS_SCRUB;
            pass_q.op <= MOP_SCRUB;
            pass_q.by_way <= 1'b1;
            pass_q.set <= scrub_set_q;
            pass_q.way <= scrub_way_q;
          end
        end
      end
    end

    assign bank_valid_o[bank] = shown;
    assign bank_o[bank] = pass_q;
    assign command_outstanding[bank] = (valid_q && kind_q == PASS_COMMAND) ||
        (inflight_q && flight_kind_q == PASS_COMMAND);
    assign flip_outstanding[bank] = (valid_q && kind_q == PASS_FLIP) ||
        (inflight_q && flight_kind_q == PASS_FLIP);

    // Command cursors
    // The next row is registered from the row in every cycle, so a step only selects it. It
    // is current whenever the row held still in the last cycle, which holds at every step,
    // because a step loads the pass register and the bank picks no pass in the next cycle.
    // The increment is made in two halves with the carry into the upper half kept in a
    // register, because synthesis builds a single increment of the whole row as one ripple
    // chain. The cursor holds still in a whole-cache command, which walks sets and ways instead.
    assign row_step = !whole_q && ((setup_third_q && int'(base_q[BANK_BITS-1:0]) > bank) ||
        (load && pick_command));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_q <= '0;
        row_carry_q <= 1'b0;
        row_next_q <= '0;
        row_next_carry_q <= 1'b0;
      end else begin
        if (setup_first_q) begin
          row_q <= base_row;
          row_carry_q <= &base_row[ROW_LOW_W-1:0];
        end else if (row_step) begin
          row_q <= row_next_q;
          row_carry_q <= row_next_carry_q;
        end
        row_next_q <= {
          row_q[ROW_W-1:ROW_LOW_W] + (ROW_W - ROW_LOW_W)'(row_carry_q),
          row_q[ROW_LOW_W-1:0] + ROW_LOW_W'(1)
        };
        row_next_carry_q <= &row_q[ROW_LOW_W-1:1] && !row_q[0];
      end
    end

    // The limit compare is registered to keep it off the step of the cursor. It lags the
    // cursor by a cycle, which is safe because a stepped cursor has just loaded the pass
    // register, so the bank picks no pass in the next cycle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        range_left_q <= 1'b0;
      end else begin
        range_left_q <= cursor_below(cursor, limit_q);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        whole_set_q  <= '0;
        whole_way_q  <= '0;
        whole_left_q <= 1'b0;
      end else if (start) begin
        whole_set_q  <= '0;
        whole_way_q  <= '0;
        whole_left_q <= cmd_i.whole;
      end else if (load && pick_command) begin
        whole_way_q <= (whole_way_q == LAST_WAY) ? '0 : whole_way_q + way_idx_t'(1);
        if (whole_way_q == LAST_WAY) begin
          whole_set_q <= whole_set_q + set_idx_t'(1);
          if (whole_set_q == LAST_SET) whole_left_q <= 1'b0;
        end
      end
    end

    // Flip cursor
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flip_line_q <= '1;
      end else if (flip_accept) begin
        flip_line_q <= page_cursor_t'(bank);
      end else if (load && pick_flip) begin
        flip_line_q <= flip_line_q + page_cursor_t'(BANKS);
      end
    end

    // Scrub cursor, way-minor through every set, stepped when a pass is taken
    logic scrub_taken;

    assign scrub_taken = take && kind_q == PASS_SCRUB;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scrub_set_q  <= '0;
        scrub_way_q  <= '0;
        scrub_owed_q <= '0;
      end else begin
        if (!scrub_run) begin
          scrub_owed_q <= '0;
        end else if (scrub_tick && !scrub_taken && scrub_owed_q != '1) begin
          scrub_owed_q <= scrub_owed_q + 1'b1;
        end else if (!scrub_tick && scrub_taken && scrub_owed_q != '0) begin
          scrub_owed_q <= scrub_owed_q - 1'b1;
        end

        if (scrub_taken) begin
          scrub_way_q <= (scrub_way_q == LAST_WAY) ? '0 : scrub_way_q + way_idx_t'(1);
          if (scrub_way_q == LAST_WAY) scrub_set_q <= scrub_set_q + set_idx_t'(1);
        end
      end
    end

    // CHECKS
`ifndef SYNTHESIS
    // The previous cycle is held in registers rather than read through $past or |=>, because
    // in a generate loop Verilator 5.052 keeps one copy of that state, taken from bank 0.
    logic range_step_q;  // a range pass was chosen
    row_t row_before_q;
    logic scrub_step_q;
    set_idx_t scrub_set_before_q;
    way_idx_t scrub_way_before_q;
    logic pass_held_q;  // shown and not taken
    bank_maint_req_t pass_before_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        range_step_q <= 1'b0;
        row_before_q <= '0;
        scrub_step_q <= 1'b0;
        scrub_set_before_q <= '0;
        scrub_way_before_q <= '0;
        pass_held_q <= 1'b0;
        pass_before_q <= '0;
      end else begin
        range_step_q <= load && pick_command && !whole_q;
        if (load && pick_command && !whole_q) row_before_q <= row_q;

        scrub_step_q <= scrub_taken;
        if (scrub_taken) begin
          scrub_set_before_q <= scrub_set_q;
          scrub_way_before_q <= scrub_way_q;
        end

        pass_held_q <= bank_valid_o[bank] && !bank_ready_i[bank];
        pass_before_q <= pass_q;
      end
    end

    `HDC_ASSERT(one_pass_in_flight_a, take |-> (!inflight_q || bank_done_i[bank]))
    `HDC_ASSERT(done_needs_pass_a, bank_done_i[bank] |-> inflight_q)
    `HDC_ASSERT(pass_stable_a, pass_held_q |-> (bank_valid_o[bank] && pass_q == pass_before_q))
    `HDC_ASSERT(range_line_of_bank_a,
                (valid_q && kind_q == PASS_COMMAND && !pass_q.by_way) |->
                (pass_q.addr[BANK_BITS-1:0] == BANK_SEL && pass_q.addr >= base_q
                 && {1'b0, pass_q.addr} < limit_q))
    `HDC_ASSERT(range_ascends_a, range_step_q |-> (row_q > row_before_q))
    `HDC_ASSERT(row_carry_current_a, row_carry_q == &row_q[ROW_LOW_W-1:0])
    `HDC_ASSERT(row_next_current_a, row_step |-> (row_next_q == row_q + row_t'(1)))
    `HDC_ASSERT_NEVER(range_step_in_setup_a, load && pick_command && !whole_q && setup_q)
    `HDC_ASSERT(flip_line_of_bank_a,
                (valid_q && kind_q == PASS_FLIP) |->
                (pass_q.addr[BANK_BITS-1:0] == BANK_SEL && pass_q.flip))
    `HDC_ASSERT(scrub_way_in_range_a,
                (valid_q && kind_q == PASS_SCRUB) |->
                (int'(pass_q.way) < int'(WAYS) && pass_q.by_way && pass_q.op == MOP_SCRUB))
    `HDC_ASSERT(scrub_step_order_a,
                scrub_step_q |->
                ((scrub_way_q == scrub_way_before_q + way_idx_t'(1) &&
                  scrub_set_q == scrub_set_before_q) ||
                 (scrub_way_q == '0 && scrub_way_before_q == LAST_WAY &&
                  scrub_set_q == scrub_set_before_q + set_idx_t'(1))))
    `HDC_ASSERT(
        whole_way_in_range_a,
        (valid_q && kind_q == PASS_COMMAND && pass_q.by_way) |-> int'(pass_q.way) < int'(WAYS))
`endif
  end

  // REGISTER COMMANDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whole_q <= 1'b0;
      command_op_q <= MOP_FLUSH;
      base_q <= '0;
      limit_q <= '0;
    end else if (start) begin
      whole_q <= cmd_i.whole;
      command_op_q <= cmd_i.inval ? MOP_INVAL : MOP_FLUSH;
      base_q <= cmd_i.base;
      limit_q <= cmd_i.limit;
    end
  end

  // Victim entries of the command, compared a cycle late for timing
  logic [VB_ENTRIES-1:0] victim_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_hit_q <= '0;
    end else begin
      for (int entry = 0; entry < int'(VB_ENTRIES); entry++) begin
        victim_hit_q[entry] <= vb_view_i[entry].valid &&
            (whole_q || (!cursor_below({1'b0, vb_view_i[entry].addr}, {1'b0, base_q}) &&
                         cursor_below({1'b0, vb_view_i[entry].addr}, limit_q)));
      end
    end
  end

  // A command ends when its passes have finished and, from a view sampled
  // after the last pass finished, no victim entry holds one of its lines.
  logic passes_finished;
  logic settled_q;
  logic finish;
  logic done_q;

  assign passes_finished = busy_q && !setup_q && !(|command_left) && !(|command_outstanding) &&
      !start_i;
  assign finish = passes_finished && settled_q && !(|victim_hit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      settled_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      settled_q <= passes_finished && !finish;
      done_q <= finish;
      if (start) begin
        busy_q <= 1'b1;
      end else if (finish) begin
        busy_q <= 1'b0;
      end
    end
  end

  // The done pulse is registered off the finish decision, and busy holds through it so that
  // the status never shows the command neither busy nor done.
  assign busy_o = busy_q || done_q;
  assign done_o = done_q;

  // FLIP PASSES
  logic flip_finish;

  assign flip_finish = flip_active_q && !(|flip_left) && !(|flip_outstanding);
  assign flip_pass_ready_o = !flip_active_q;
  assign flip_pass_done_o = flip_finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_active_q <= 1'b0;
      flip_op_q <= MOP_FLUSH;
      flip_page_q <= '0;
    end else if (flip_accept) begin
      flip_active_q <= 1'b1;
      flip_op_q <= (flip_pass_i.step == FLIP_STEP_OWN) ? MOP_OWN : MOP_FLUSH;
      flip_page_q <= flip_pass_i.page;
    end else if (flip_finish) begin
      flip_active_q <= 1'b0;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{csr_i.devmem_base, csr_i.devmem_limit, csr_i.bias_table_base};

  // CHECKS
  `HDC_ASSERT(done_when_busy_a, done_o |-> busy_o)
  `HDC_ASSERT(start_when_idle_a, start_i |-> !busy_o)
  `HDC_ASSERT(flip_done_when_active_a, flip_pass_done_o |-> flip_active_q)
  `HDC_ASSERT_STABLE(flip_pass_stable_a, flip_pass_valid_i, flip_pass_ready_o, flip_pass_i)
  `HDC_ASSERT_INIT(
      geometry_a,
      BANKS == (1 << BANK_BITS) && WAYS <= (1 << WAY_IDX_W) && SETS == (1 << SET_IDX_W) && BANKS <= (1 << PAGE_LINE_W))

endmodule
