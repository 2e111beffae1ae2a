// DFT smoothing definitions
package tce_fsmooth_pkg;

  import tce_pkg::*;
  import tce_fsmooth_table_pkg::*;

  // Sizes
  localparam int unsigned FS_GROUPS = MAX_USERS;
  localparam int unsigned FS_GROUP_W = $clog2(FS_GROUPS);
  localparam int unsigned FS_SLOTS = MAX_PORTS;
  localparam int unsigned FS_BANDS = 4;
  localparam int unsigned FS_SLOT_W = $clog2(FS_SLOTS);
  localparam int unsigned FS_ENGINES = NUM_DFT;
  localparam int unsigned FS_HALVES = MAX_ANT / FS_ENGINES;
  localparam int unsigned FS_BANKS = DFT_LANES;
  localparam int unsigned FS_PT_MAX = 576;
  localparam int unsigned FS_PT_W = 11;
  localparam int unsigned FS_NT_W = 12;
  localparam int unsigned FS_SC_EXT_W = 14;
  localparam int unsigned FS_PILOT_W = 12;
  localparam int unsigned FS_IN_ROWS = 1024;
  localparam int unsigned FS_IN_ROW_W = $clog2(FS_IN_ROWS);
  localparam int unsigned FS_DLY_ROWS = 2 * FS_HALVES * FS_PT_MAX / FS_BANKS;
  localparam int unsigned FS_DLY_ROW_W = $clog2(FS_DLY_ROWS);
  localparam int unsigned FS_DLY_QUARTERS = 4;
  localparam int unsigned FS_DLY_QUARTER_W = $clog2(FS_DLY_QUARTERS);
  localparam int unsigned FS_DLY_QUARTER_ROWS = FS_DLY_ROWS / FS_DLY_QUARTERS;
  localparam int unsigned FS_PT_SMALL = FS_PT_MAX / 2;
  localparam int unsigned FS_OUT_SLOT_ROWS = 1024;
  localparam int unsigned FS_OUT_ROWS = FS_SLOTS * FS_OUT_SLOT_ROWS;
  localparam int unsigned FS_OUT_ROW_W = $clog2(FS_OUT_ROWS);
  localparam int unsigned FS_WINDOW_W = 12;
  localparam int unsigned FS_EPOCH_W = 3;
  localparam int unsigned FS_EXT_HALF = 64;
  localparam int unsigned FS_EXT_ADDR_W = $clog2(2 * FS_EXT_HALF);
  localparam int unsigned FS_EXT_ROWS = 2 * FS_EXT_HALF / FS_BANKS;
  localparam int unsigned FS_EXT_ROW_W = $clog2(FS_EXT_ROWS);
  localparam int unsigned FS_ROT_W = 33;

  typedef logic signed [FS_SC_EXT_W-1:0] sc_ext_t;
  typedef logic [FS_PILOT_W-1:0] pilot_idx_t;
  typedef logic [FS_GROUP_W-1:0] group_t;
  typedef logic [FS_SLOT_W-1:0] oslot_t;
  typedef logic [FS_EPOCH_W-1:0] fs_epoch_t;
  typedef logic [FS_DLY_QUARTER_W-1:0] dly_quarter_t;
  typedef logic [FS_DLY_ROW_W-1:0] dly_row_t;
  typedef logic signed [FS_ROT_W-1:0] fs_rotation_t;

  // One port of a comb group
  typedef struct packed {
    user_t      user;
    port_t      port;
    logic [2:0] shift;
    oslot_t     slot;
  } fs_port_t;

  // Comb group of the running pass
  typedef struct packed {
    logic                     valid;
    logic                     ready;
    logic                     complete;
    logic                     fallback;
    logic                     fault;
    logic [MAX_USERS-1:0]     users;
    comb_e                    comb;
    logic [SC_W:0]            alloc_first;
    logic [SC_W:0]            alloc_end;
    sc_t                      first_sc;
    pilot_idx_t               base;
    pilot_idx_t               pilots;
    band_t                    band;
    logic [2:0]               num_ports;
    logic [3:0]               spacing;
    fs_port_t [MAX_PORTS-1:0] ports;
  } fs_group_info_t;

  // Output slot holder, pushed in order of allocation start
  typedef struct packed {
    group_t        group;
    user_t         user;
    port_t         port;
    logic [SC_W:0] alloc_first;
    logic [SC_W:0] alloc_end;
  } fs_holder_t;

  // Transform in flight, from the feeder to the collector
  typedef struct packed {
    logic          forward;
    logic          half;
    dly_quarter_t  job;
    dly_row_t      dly_row;
    logic          job_last;
    group_t        group;
    oslot_t        slot;
    logic [9:0]    beats;
    sc_ext_t       first_sc;
    logic [SC_W:0] keep_first;
    logic [SC_W:0] keep_end;
    phase_t        phase_step;
    phase_t        phase_first;
    logic [15:0]   recip;
    logic [3:0]    shift;
  } fs_xform_t;

  // Engine tag
  typedef struct packed {
    logic [4:0] reserved;
    fs_epoch_t  epoch;
    logic       forward;
    logic       half;
    port_t      port;
    group_t     group;
  } fs_tag_t;

  // Job completion, every estimate of the group below keep_end is written
  typedef struct packed {
    group_t        group;
    logic [SC_W:0] keep_end;
  } fs_done_t;

  // Read one word of a sub-band table. Each row is read with a constant row
  // index and the rows are muxed after, because Yosys would otherwise build
  // one ROM of the whole table, over the flow's 4,096-bit limit.
  function automatic band_word_t band_word(band_word_t rows[BAND_ROWS][BAND_ROW_LEN],
                                           logic [8:0] index);
    case (index[8:7])
      2'd0: return rows[0][index[6:0]];
      2'd1: return rows[1][index[6:0]];
      default: return rows[2][index[6:0]];
    endcase
  endfunction

  // Sub-band plan of an allocation, zero count for no plan
  function automatic band_t band_lookup(comb_e comb, prb_t prb_count);
    band_t            entry;
    logic       [8:0] index;
    band_word_t [4:0] words;
    entry = '0;
    words = '0;
    index = 9'(32'(prb_count) - 1);
    if (prb_count != '0 && 32'(prb_count) <= MAX_PRB) begin
      unique case (comb)
        COMB_2: begin
          words[0] = band_word(BAND_COMB2_WORD0, index);
          words[1] = band_word(BAND_COMB2_WORD1, index);
          words[2] = band_word(BAND_COMB2_WORD2, index);
          words[3] = band_word(BAND_COMB2_WORD3, index);
          words[4] = band_word(BAND_COMB2_WORD4, index);
        end
        COMB_4: begin
          words[0] = band_word(BAND_COMB4_WORD0, index);
          words[1] = band_word(BAND_COMB4_WORD1, index);
          words[2] = band_word(BAND_COMB4_WORD2, index);
          words[3] = band_word(BAND_COMB4_WORD3, index);
          words[4] = band_word(BAND_COMB4_WORD4, index);
        end
        COMB_8: begin
          words[0] = band_word(BAND_COMB8_WORD0, index);
          words[1] = band_word(BAND_COMB8_WORD1, index);
          words[2] = band_word(BAND_COMB8_WORD2, index);
          words[3] = band_word(BAND_COMB8_WORD3, index);
          words[4] = band_word(BAND_COMB8_WORD4, index);
        end
        default: words = '0;
      endcase
    end

    // Unpack the fields, first field lowest
    entry.count    = words[0][2:0];
    entry.points   = words[0][13:3];
    entry.shift    = words[0][17:14];
    entry.start[0] = words[1][11:0];
    entry.start[1] = words[1][23:12];
    entry.start[2] = words[2][11:0];
    entry.start[3] = words[2][23:12];
    entry.split[0] = words[3][11:0];
    entry.split[1] = words[3][23:12];
    entry.split[2] = words[4][11:0];
    entry.recip    = words[4][27:12];
    return entry;
  endfunction

endpackage
