// Burst walking shared by the read and write sides of the port ingress.

package hdc_ingress_pkg;

  import hdc_pkg::*;

  localparam int unsigned PAGE_LINES_W = PAGE_OFFSET_W - LINE_OFFSET_W;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2
  } axi_burst_e;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [LINE_OFFSET_W-1:0] line_offset_t;
  typedef logic [PAGE_OFFSET_W-1:0] page_offset_t;
  typedef logic [PAGE_LINES_W-1:0] page_line_t;
  typedef logic [7:0] beat_count_t;

  // Beats of one line operation, as the R and W sides walk them
  typedef struct packed {
    line_offset_t offset;        // first beat, may be unaligned
    logic [2:0]   size;
    beat_count_t  beats_m1;      // beats in the line operation minus one
    line_offset_t wrap_mask;     // offset bits that advance between beats
    logic         last;          // last line operation of the burst
    logic         revisit_head;  // the burst comes back to this line at its end
    logic         revisit_tail;  // the burst's return to its first line
  } beat_plan_t;

  // A burst still to be split
  typedef struct packed {
    axi_id_t      id;
    addr_t        addr;         // next beat
    logic [2:0]   size;
    axi_burst_e   burst;
    logic [7:0]   beats_m1;     // beats left minus one
    page_offset_t region_mask;  // WRAP region, or the page for INCR
    logic         alloc;
    logic         revisit;      // WRAP region of several lines entered inside a line
    logic         first;        // no line operation split off yet
  } burst_t;

  typedef struct packed {
    line_addr_t line;
    beat_plan_t plan;
    burst_t     rest;  // the burst after this line operation
  } line_step_t;

  // Lines of a page that a burst can touch
  typedef struct packed {
    page_addr_t page;
    page_line_t low;
    page_line_t high;
  } line_span_t;

  function automatic line_offset_t size_mask(logic [2:0] size);
    return line_offset_t'((7'd1 << size) - 7'd1);
  endfunction

  // Bytes of a WRAP region less one. A WRAP burst has 2, 4, 8 or 16 beats, so
  // the region size is a power of two and needs no adder.
  function automatic page_offset_t wrap_region_mask(logic [7:0] len, logic [2:0] size);
    return page_offset_t'({4'd0, len} << size) | page_offset_t'(size_mask(size));
  endfunction

  // BURST START
  function automatic burst_t burst_start(axi_id_t id, addr_t addr, logic [7:0] len,
                                         logic [2:0] size, logic [1:0] burst, logic alloc);
    burst_t start;
    start.id = id;
    start.addr = addr;
    start.size = size;
    start.burst = axi_burst_e'(burst);
    start.beats_m1 = len;
    start.alloc = alloc;
    if (burst == BURST_WRAP) begin
      start.region_mask = wrap_region_mask(len, size);
    end else begin
      start.region_mask = '1;
    end
    // Such a burst covers its whole region, so it wraps back into the line it started in
    start.revisit = (burst == BURST_WRAP) && (start.region_mask[PAGE_OFFSET_W-1:LINE_OFFSET_W] != '0) &&
        (addr[LINE_OFFSET_W-1:0] != '0);
    start.first = 1'b1;
    return start;
  endfunction

  // ONE LINE OPERATION
  function automatic line_step_t line_step(burst_t burst);
    line_step_t   step;
    line_offset_t offset;
    line_offset_t room_m1;
    logic         small_wrap;
    logic         ends_here;
    page_offset_t next_in_page;

    // Beats from the first one to the line end, less one. The first beat is
    // aligned to its size, so this needs a shift but no subtraction.
    offset = burst.addr[LINE_OFFSET_W-1:0];
    room_m1 = ~(offset | size_mask(burst.size)) >> burst.size;
    small_wrap = (burst.burst == BURST_WRAP) && (burst.region_mask[PAGE_OFFSET_W-1:LINE_OFFSET_W] == '0);
    ends_here = (burst.burst == BURST_FIXED) || small_wrap || (burst.beats_m1 <= beat_count_t'(room_m1));

    step.line = burst.addr[ADDR_W-1:LINE_OFFSET_W];
    step.plan.offset = offset;
    step.plan.size = burst.size;
    // Every beat of a FIXED burst uses the same bytes, so the burst is one line operation
    if (burst.burst == BURST_FIXED) begin
      step.plan.wrap_mask = '0;
    end else if (small_wrap) begin
      step.plan.wrap_mask = burst.region_mask[LINE_OFFSET_W-1:0];
    end else begin
      step.plan.wrap_mask = '1;
    end

    if (ends_here) begin
      step.plan.beats_m1 = burst.beats_m1;
    end else begin
      step.plan.beats_m1 = beat_count_t'(room_m1);
    end
    step.plan.last = ends_here;
    step.plan.revisit_head = burst.revisit && burst.first;
    step.plan.revisit_tail = burst.revisit && !burst.first && step.plan.last;

    // Next line start; a WRAP region folds back to its base. The count is
    // only used when this line is not the last, and then the line took the
    // room to its end.
    step.rest = burst;
    step.rest.beats_m1 = burst.beats_m1 + {2'b11, ~room_m1};
    step.rest.first = 1'b0;
    if (burst.burst != BURST_FIXED) begin
      next_in_page = {
        burst.addr[PAGE_OFFSET_W-1:LINE_OFFSET_W] + page_line_t'(1), line_offset_t'(0)
      };
      step.rest.addr[PAGE_OFFSET_W-1:0] = (burst.addr[PAGE_OFFSET_W-1:0] & ~burst.region_mask)
          | (next_in_page & burst.region_mask);
    end
    return step;
  endfunction

  // Lines of the page from the first to the last that a burst can touch
  function automatic line_span_t line_span(addr_t addr, logic [7:0] len, logic [2:0] size,
                                           logic [1:0] burst);
    line_span_t span;
    page_offset_t region_mask;
    logic [PAGE_OFFSET_W:0] incr_end;
    span.page = addr[ADDR_W-1:PAGE_OFFSET_W];
    span.low = addr[PAGE_OFFSET_W-1:LINE_OFFSET_W];
    region_mask = wrap_region_mask(len, size);
    incr_end = {1'b0, addr[PAGE_OFFSET_W-1:0] & ~{6'd0, size_mask(size)}} +
        (({5'd0, len} + 13'd1) << size) - 13'd1;
    unique case (burst)
      BURST_FIXED: begin
        span.high = span.low;
      end
      BURST_WRAP: begin
        span.low  = page_line_t'((addr[PAGE_OFFSET_W-1:0] & ~region_mask) >> LINE_OFFSET_W);
        span.high = page_line_t'((addr[PAGE_OFFSET_W-1:0] | region_mask) >> LINE_OFFSET_W);
      end
      default: begin
        // A reserved burst type runs as INCR; a burst over the page end is cut at it
        span.high = incr_end[PAGE_OFFSET_W] ? '1 : incr_end[PAGE_OFFSET_W-1:LINE_OFFSET_W];
      end
    endcase
    return span;
  endfunction

  function automatic logic span_hit(line_span_t span, line_addr_t line);
    return (line[LINE_ADDR_W-1:PAGE_LINES_W] == span.page)
        && (line[PAGE_LINES_W-1:0] >= span.low) && (line[PAGE_LINES_W-1:0] <= span.high);
  endfunction

  // Offset of the beat after this one within its line operation
  function automatic line_offset_t next_offset(line_offset_t offset, logic [2:0] size,
                                               line_offset_t wrap_mask);
    line_offset_t advanced;
    advanced = (offset & ~size_mask(size)) + line_offset_t'(7'd1 << size);
    return (offset & ~wrap_mask) | (advanced & wrap_mask);
  endfunction

  // Line bytes that a beat at this offset and size carries
  function automatic line_mask_t beat_bytes(line_offset_t offset, logic [2:0] size);
    line_mask_t   upto;
    line_mask_t   from;
    line_offset_t aligned;
    aligned = offset & ~size_mask(size);
    upto = line_mask_t'(((65'd1 << (7'd1 << size)) - 65'd1) << aligned);
    from = ~line_mask_t'((65'd1 << offset) - 65'd1);
    return upto & from;
  endfunction

endpackage
