// Simulation model state shared by the RAM wrappers, included in their bodies.

localparam int unsigned WORDS = (WIDTH + 31) / 32;

logic [WIDTH-1:0] memory[DEPTH];
logic [WIDTH-1:0] rdata_q;
// Rows are filled from whole 32-bit words of the hook's pattern
/* verilator lint_off UNUSEDSIGNAL */
logic [WORDS*32-1:0] pattern;
/* verilator lint_on UNUSEDSIGNAL */
int ram_id;

// START STATE
// Contents start from the seeded pattern of the RAM hook, so that every
// simulator of the project sees the same start state for one seed.
initial begin
  ram_id = hdc_ram_pkg::hdc_ram_register($sformatf("%m"), DEPTH, WIDTH);
  for (int row = 0; row <= int'(DEPTH); row++) begin
    for (int word = 0; word < int'(WORDS); word++) begin
      pattern[word*32+:32] = hdc_ram_pkg::hdc_ram_random_word(ram_id, row, word);
    end
    if (row < int'(DEPTH)) begin
      memory[row] = pattern[WIDTH-1:0];
    end else begin
      rdata_q = pattern[WIDTH-1:0];
    end
  end
end

// READ REPORTS
// Each read is told to the hook at its edge, so a testbench can time it
task automatic report_read(input int row);
  hdc_ram_pkg::hdc_ram_row_read(ram_id, row);
endtask

// BIT FLIPS
// The access block of the including module calls this after its read and
// write of each edge. Flips land on the array updated in place, so they act
// on data written at the same edge.
task automatic apply_flips();
  int flip_row;
  int flip_bit;
  if (hdc_ram_pkg::hdc_ram_flip_pending() != 0) begin
    while (hdc_ram_pkg::hdc_ram_flip_take(
        ram_id, flip_row, flip_bit
    ) != 0) begin
      if (flip_row < int'(DEPTH) && flip_bit < int'(WIDTH)) begin
        memory[flip_row][flip_bit] = !memory[flip_row][flip_bit];
      end
    end
  end
endtask
