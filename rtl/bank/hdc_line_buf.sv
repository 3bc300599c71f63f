// Bank line buffers: fills and write data merged byte by byte.

`include "hdc_assert.svh"

module hdc_line_buf
  import hdc_pkg::*;
  import hdc_bank_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation: stage 5 takes the lowest free buffer, trackers the highest
    output logic          free_low_valid_o,
    output lb_idx_t       free_low_o,
    output logic          free_high_valid_o,
    output lb_idx_t       free_high_o,
    input  logic          take_low_i,
    input  logic          take_high_i,
    input  logic          release_i,
    input  lb_idx_t       release_lb_i,
    input  logic          release_fix_i,      // rewrite of a scrubbed line
    input  lb_idx_t       release_fix_lb_i,
    output logic    [3:0] free_count_o,
    output logic          free_spare_o,       // three or more free

    // Fills, merged under the bytes not yet written
    input logic          pool_valid_i,
    input pool_data_t    pool_i,
    input logic          hbm_valid_i,   // lands the cycle after, so it may name a buffer taken now
    input lb_idx_t       hbm_lb_i,
    input logic          hbm_poison_i,
    input line_data_t    hbm_data_i,
    input logic          old_valid_i,   // old line read by a partial write hit
    input lb_idx_t       old_lb_i,
    input logic          old_poison_i,
    input line_data_t    old_data_i,
    input granule_mask_t old_bad_i,

    // Write data from the port
    input logic     wdata_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The bank field was used by the crossbar to route the data
    input wr_data_t wdata_i,
    // verilator lint_on UNUSEDSIGNAL

    // Reads for the data array write and the response. The write read is
    // taken a cycle early, from the state the buffer will have in stage 5.
    input  lb_idx_t       read_next_lb_i,
    output line_data_t    read_data_o,
    output logic          read_poison_o,
    output granule_mask_t read_bad_o,
    input  lb_idx_t       rsp_lb_i,
    output line_data_t    rsp_data_o,
    output logic          rsp_poison_o
);

  localparam int unsigned GRANULE_BYTES = GRANULE_BITS / 8;

  logic          [LINE_BUFFERS-1:0] busy_q;
  line_data_t    [LINE_BUFFERS-1:0] data_q;
  line_mask_t    [LINE_BUFFERS-1:0] mask_q;
  logic          [LINE_BUFFERS-1:0] write_poison_q;
  logic          [LINE_BUFFERS-1:0] fill_poison_q;
  granule_mask_t [LINE_BUFFERS-1:0] bad_q;
  logic          [LINE_BUFFERS-1:0] final_poison;
  line_data_t    [LINE_BUFFERS-1:0] data_d;
  line_mask_t    [LINE_BUFFERS-1:0] mask_d;
  logic          [LINE_BUFFERS-1:0] poison_d;  // final poison after this cycle
  granule_mask_t [LINE_BUFFERS-1:0] bad_d;

  // FREE BUFFERS
  always_comb begin
    free_low_valid_o = 1'b0;
    free_low_o = '0;
    free_high_valid_o = 1'b0;
    free_high_o = '0;
    free_count_o = '0;
    for (int lb = LINE_BUFFERS - 1; lb >= 0; lb--) begin
      if (!busy_q[lb]) begin
        free_low_valid_o = 1'b1;
        free_low_o = lb_idx_t'(lb);
      end
    end
    for (int lb = 0; lb < LINE_BUFFERS; lb++) begin
      if (!busy_q[lb]) begin
        free_high_o  = lb_idx_t'(lb);
        free_count_o = free_count_o + 4'd1;
      end
    end
    free_high_valid_o = (free_count_o >= 4'd2);
    free_spare_o = (free_count_o >= 4'd3);
  end

  // HBM FILL REGISTER
  // The line from the device memory interface is merged a cycle after it is
  // taken, so that it reaches no buffer write enable straight from the port.
  // A device read takes its buffer in the cycle of that handshake. The line,
  // its buffer and its poison are taken in every cycle and read only behind
  // hbm_valid_q, because an enable from the handshake would join the port's
  // short data path to the long take path, and hold delay on the short one
  // would then lengthen both.
  logic       hbm_valid_q;
  lb_idx_t    hbm_lb_q;
  logic       hbm_poison_q;
  line_data_t hbm_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hbm_valid_q  <= 1'b0;
      hbm_lb_q     <= '0;
      hbm_poison_q <= 1'b0;
    end else begin
      hbm_valid_q  <= hbm_valid_i;
      hbm_lb_q     <= hbm_lb_i;
      hbm_poison_q <= hbm_poison_i;
    end
  end

  always_ff @(posedge clk_i) begin
    hbm_data_q <= hbm_data_i;
  end

  // STATE AND MERGE
  for (genvar lb = 0; lb < LINE_BUFFERS; lb++) begin : gen_lb
    logic       fill_valid;
    line_data_t fill_data;
    logic       fill_poison;
    logic       write_valid;
    logic       take;
    logic       freed;

    assign take = (take_low_i && free_low_o == lb_idx_t'(lb)) ||
                  (take_high_i && free_high_o == lb_idx_t'(lb));
    assign freed = (release_i && release_lb_i == lb_idx_t'(lb)) ||
                   (release_fix_i && release_fix_lb_i == lb_idx_t'(lb));

    always_comb begin
      fill_valid  = 1'b0;
      fill_data   = '0;
      fill_poison = 1'b0;
      if (pool_valid_i && pool_i.lb == lb_idx_t'(lb)) begin
        fill_valid  = 1'b1;
        fill_data   = pool_i.data;
        fill_poison = pool_i.poison;
      end else if (hbm_valid_q && hbm_lb_q == lb_idx_t'(lb)) begin
        fill_valid  = 1'b1;
        fill_data   = hbm_data_q;
        fill_poison = hbm_poison_q;
      end else if (old_valid_i && old_lb_i == lb_idx_t'(lb)) begin
        fill_valid  = 1'b1;
        fill_data   = old_data_i;
        fill_poison = old_poison_i;
      end
    end

    assign write_valid = wdata_valid_i && (wdata_i.lb == lb_idx_t'(lb));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[lb] <= 1'b0;
      end else if (take) begin
        busy_q[lb] <= 1'b1;
      end else if (freed) begin
        busy_q[lb] <= 1'b0;
      end
    end

    // A buffer is cleared when it is freed rather than when it is taken,
    // because the take of an HBM line is decided late, from its tracker
    logic write_poison_d;
    logic fill_poison_d;

    always_comb begin
      mask_d[lb] = mask_q[lb];
      write_poison_d = write_poison_q[lb];
      fill_poison_d = fill_poison_q[lb];
      bad_d[lb] = bad_q[lb];
      if (freed) begin
        mask_d[lb] = '0;
        write_poison_d = 1'b0;
        fill_poison_d = 1'b0;
        bad_d[lb] = '0;
      end else begin
        if (write_valid) begin
          mask_d[lb] = mask_q[lb] | wdata_i.mask;
          write_poison_d = write_poison_q[lb] | wdata_i.poison;
        end
        if (fill_valid) begin
          fill_poison_d = fill_poison;
        end
        if (old_valid_i && old_lb_i == lb_idx_t'(lb)) begin
          bad_d[lb] = old_bad_i;
        end
      end
      poison_d[lb] = write_poison_d || (fill_poison_d && !(&mask_d[lb]));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q[lb] <= '0;
        write_poison_q[lb] <= 1'b0;
        fill_poison_q[lb] <= 1'b0;
        bad_q[lb] <= '0;
      end else begin
        mask_q[lb] <= mask_d[lb];
        write_poison_q[lb] <= write_poison_d;
        fill_poison_q[lb] <= fill_poison_d;
        bad_q[lb] <= bad_d[lb];
      end
    end

    // A fill lands under the bytes that no write has covered yet, so the
    // result is the same whichever of the two arrives first.
    always_comb begin
      data_d[lb] = data_q[lb];
      for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
        if (write_valid && wdata_i.mask[byte_index]) begin
          data_d[lb][byte_index*8+:8] = wdata_i.data[byte_index*8+:8];
        end else if (fill_valid && !mask_q[lb][byte_index]) begin
          data_d[lb][byte_index*8+:8] = fill_data[byte_index*8+:8];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      data_q[lb] <= data_d[lb];
    end

    // A full-line write replaces a poisoned fill; a partial one keeps it
    assign final_poison[lb] = write_poison_q[lb] || (fill_poison_q[lb] && !(&mask_q[lb]));

    `HDC_ASSERT_NEVER(free_clear_a,
                      !busy_q[lb] && ((mask_q[lb] != '0) || write_poison_q[lb] ||
                                                  fill_poison_q[lb] || (bad_q[lb] != '0)))
  end

  // READ PORTS
  // The data array write reads its buffer at stage 4 from the next state, so
  // stage 5 sees the same line as a read of the buffer in stage 5 would, and
  // the buffer mux stays off the path from stage 5 to the RAM pins.
  line_data_t    read_data_q;
  logic          read_poison_q;
  granule_mask_t read_bad_q;

  always_ff @(posedge clk_i) begin
    read_data_q <= data_d[read_next_lb_i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_poison_q <= 1'b0;
      read_bad_q <= '0;
    end else begin
      read_poison_q <= poison_d[read_next_lb_i];
      for (int granule = 0; granule < GRANULES; granule++) begin
        read_bad_q[granule] <= bad_d[read_next_lb_i][granule] &&
            !(&mask_d[read_next_lb_i][granule*GRANULE_BYTES+:GRANULE_BYTES]);
      end
    end
  end

  assign read_data_o   = read_data_q;
  assign read_poison_o = read_poison_q;
  assign read_bad_o    = read_bad_q;

  assign rsp_data_o   = data_q[rsp_lb_i];
  assign rsp_poison_o = final_poison[rsp_lb_i];

  // CHECKS
  `HDC_ASSERT_NEVER(take_busy_a,
                    (take_low_i && !free_low_valid_o) || (take_high_i && !free_high_valid_o))
  `HDC_ASSERT_NEVER(release_free_a, release_i && !busy_q[release_lb_i])
  `HDC_ASSERT_NEVER(release_fix_free_a, release_fix_i && !busy_q[release_fix_lb_i])
  `HDC_ASSERT_NEVER(release_twice_a, release_i && release_fix_i && release_lb_i == release_fix_lb_i)
  `HDC_ASSERT_NEVER(write_free_a, wdata_valid_i && !busy_q[wdata_i.lb])
  `HDC_ASSERT_NEVER(pool_free_a, pool_valid_i && !busy_q[pool_i.lb])
  `HDC_ASSERT_NEVER(hbm_free_a, hbm_valid_q && !busy_q[hbm_lb_q])
  `HDC_ASSERT_NEVER(hbm_untaken_a,
                    hbm_valid_i && !busy_q[hbm_lb_i] && !(take_high_i && hbm_lb_i == free_high_o))
  `HDC_ASSERT_NEVER(hbm_pool_same_a, hbm_valid_q && pool_valid_i && pool_i.lb == hbm_lb_q)
  `HDC_ASSERT(count_a, free_count_o == 4'(LINE_BUFFERS - $countones(busy_q)))

endmodule
