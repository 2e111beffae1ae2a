// Ring word address
module tce_ring_addr
  import tce_pkg::*;
#(
    parameter tce_cfg_t    CFG        = TCE_CFG,
    parameter int unsigned NUM_BANKS  = 32,
    parameter int unsigned BANK_DEPTH = 2048
) (
    input  rslot_t                          rslot,
    input  sc_t                             sc,
    output logic   [ $clog2(NUM_BANKS)-1:0] bank,
    output logic   [$clog2(BANK_DEPTH)-1:0] row
);

  localparam int unsigned SC_MAX = SC_PER_PRB * CFG.max_prb;
  localparam int unsigned WORDS = CFG.ring_symbols * SC_MAX;
  localparam int unsigned FLAT_W = $clog2(WORDS);
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned ROW_W = $clog2(BANK_DEPTH);
  localparam int unsigned TABLE_SIZE = 1 << RSLOT_W;

  typedef logic [FLAT_W-1:0] flat_t;

  // Build the table of ring slot base addresses
  function automatic flat_t [TABLE_SIZE-1:0] slot_bases();
    flat_t [TABLE_SIZE-1:0] bases;
    for (int slot = 0; slot < TABLE_SIZE; slot++) begin
      bases[slot] = (32'(slot) < CFG.ring_symbols) ? flat_t'(32'(slot) * SC_MAX) : '0;
    end
    return bases;
  endfunction

  localparam flat_t [TABLE_SIZE-1:0] SLOT_BASE = slot_bases();

  flat_t flat;

  // Split the flat address into bank and row
  assign flat = SLOT_BASE[rslot] + flat_t'(sc);
  assign bank = flat[BANK_W-1:0];
  assign row  = ROW_W'(flat >> BANK_W);

endmodule
