// Random stimulus transactions

typedef enum int {SNR_CLEAN, SNR_HIGH, SNR_MID, SNR_LOW} imt_snr_band_e;
typedef enum int {MARKER_INTACT, MARKER_DAMAGED, MARKER_BROKEN} imt_marker_e;
typedef enum int {CROSS_NONE, CROSS_MISS, CROSS_SLIP, CROSS_MATCH} imt_cross_mode_e;
typedef enum int {GROUP_TABLE, GROUP_SETTING} imt_write_group_e;
typedef enum int {WRITE_MEAN, WRITE_ALPHA, WRITE_BETA, WRITE_CTRL, WRITE_COND, WRITE_FRAMER, WRITE_ALIGN} imt_write_e;
typedef enum int {EVENT_TABLE, EVENT_SETTING, EVENT_RESET, EVENT_IDLE} imt_event_e;

// Stream-wide choices
class imt_stream_txn;
  rand int noise_lanes;
  rand int underrun_permille;

  constraint noise_c { noise_lanes inside {[0:400]}; }
  constraint underrun_c { underrun_permille inside {[0:2]}; }
endclass

// One coded block with its channel, erasures, gaps, marker damage and slip
class imt_block_txn;
  localparam int BURSTS = 3;
  localparam int GAPS = 3;

  rand imt_snr_band_e    band;
  rand int               ebn0_cdb;
  rand int               burst_count;
  rand int               burst_first [BURSTS];
  rand int               burst_length [BURSTS];
  rand int               gap_count;
  rand int               gap_offset [GAPS];
  rand int               gap_length [GAPS];
  rand bit               false_marker;
  rand int               false_row;
  rand int               false_column;
  rand imt_marker_e      marker;
  rand int               marker_flips;
  rand bit               slip;
  rand int               slip_lanes;
  rand imt_cross_mode_e  cross_mode;
  rand int               cross_marker;
  rand bit [7:0]         cross_erase;
  rand imt_write_group_e cross_group;

  // Filled by the caller and by post_randomize
  bit [63:0]             align;
  bit                    expect_locked;
  int                    index;
  int                    start;
  int                    cross_position;
  imt_block_spec         spec;

  // Eb/N0 bands in units of 0.01 dB
  constraint snr_weight_c { band dist {SNR_CLEAN := 5, SNR_HIGH := 2, SNR_MID := 2, SNR_LOW := 1}; }
  constraint snr_c {
    ebn0_cdb % 25 == 0;
    if (band == SNR_CLEAN) ebn0_cdb == 0;
    if (band == SNR_HIGH) ebn0_cdb inside {[600:700]};
    if (band == SNR_MID) ebn0_cdb inside {[500:575]};
    if (band == SNR_LOW) ebn0_cdb inside {[425:475]};
  }

  // Bursts of up to 384 bits, so some pass 256
  constraint burst_count_c { burst_count dist {0 := 6, 1 := 4, 2 := 1, 3 := 1}; }
  constraint burst_c {
    foreach (burst_first[i]) {
      burst_length[i] inside {[1:384]};
      burst_first[i] inside {[0:16383]};
      burst_first[i] + burst_length[i] <= 16384;
    }
  }

  // Valid gaps at offsets inside the block
  constraint gap_count_c { gap_count dist {0 := 6, 1 := 2, 2 := 1, 3 := 1}; }
  constraint gap_c {
    foreach (gap_offset[i]) {
      gap_offset[i] inside {[0:16383]};
      gap_length[i] inside {[1:8]};
    }
  }

  // Copy of the alignment word in the payload
  constraint false_marker_weight_c { false_marker dist {0 := 9, 1 := 1}; }
  constraint false_marker_c {
    false_row inside {[1:119]};
    false_column inside {[0:56]};
  }

  // Damaged markers still match at a THRESHOLD of 6 or more, broken ones miss at 10 or less
  constraint marker_weight_c {
    if (cross_mode == CROSS_NONE) marker dist {MARKER_INTACT := 16, MARKER_DAMAGED := 3, MARKER_BROKEN := 1};
  }
  constraint marker_c {
    if (marker == MARKER_INTACT) marker_flips == 0;
    if (marker == MARKER_DAMAGED) marker_flips inside {[1:5]};
    if (marker == MARKER_BROKEN) marker_flips inside {[12:30]};
  }

  // Lanes dropped or inserted inside the block
  constraint slip_weight_c { if (cross_mode == CROSS_NONE) slip dist {0 := 39, 1 := 1}; }
  constraint slip_c {
    if (!slip) slip_lanes == 0;
    if (slip) slip_lanes inside {[-200:-1], [1:200]};
  }

  // Crossed mode: a write, an erase flag and a marker miss or slip meet in one cycle
  constraint cross_weight_c { cross_mode dist {CROSS_NONE := 8, CROSS_MISS := 3, CROSS_SLIP := 1, CROSS_MATCH := 2}; }
  constraint crossed_c {
    if (cross_mode == CROSS_MISS) marker == MARKER_BROKEN;
    if (cross_mode == CROSS_MATCH) marker == MARKER_INTACT;
    if (cross_mode == CROSS_SLIP) {
      slip == 1;
      marker == MARKER_INTACT;
    }
    if (cross_mode == CROSS_MISS) slip == 0;
    if (cross_mode == CROSS_MATCH) slip == 0;
    cross_erase != 0;
  }

  // Tables are written on a crossing more often than settings
  constraint cross_group_c { cross_group dist {GROUP_TABLE := 2, GROUP_SETTING := 1}; }

  // While the framer is expected to hunt, markers stay whole so that it can lock
  constraint hunt_cross_weight_c { cross_mode dist {CROSS_NONE := 3, CROSS_MATCH := 1}; }
  constraint hunt_marker_weight_c { if (cross_mode == CROSS_NONE) marker dist {MARKER_INTACT := 4, MARKER_DAMAGED := 1}; }
  constraint hunt_c {
    if (!expect_locked) {
      cross_mode inside {CROSS_NONE, CROSS_MATCH};
      marker != MARKER_BROKEN;
      slip == 0;
    }
  }

  // Which expected marker after a slip takes the crossing, 5 being the default UNLOCK_COUNT
  constraint cross_marker_c { cross_marker dist {1 := 3, 2 := 1, 3 := 1, 4 := 1, 5 := 3}; }

  // Switch between the weights of a locked and of a hunting framer
  function void follow_framer(bit locked);
    expect_locked = locked;
    cross_weight_c.constraint_mode(locked);
    marker_weight_c.constraint_mode(locked);
    slip_weight_c.constraint_mode(locked);
    hunt_cross_weight_c.constraint_mode(!locked);
    hunt_marker_weight_c.constraint_mode(!locked);
  endfunction

  function void post_randomize();
    spec = new();
    spec.payload = imt_block_spec::random_payload();
    spec.align = align;
    spec.sigma = (band == SNR_CLEAN) ? 0.0 : imt_channel::sigma_of(ebn0_cdb / 100.0);
    spec.marker_flips = marker_flips;
    if (false_marker) spec.add_false_marker(false_row, false_column);
    for (int i = 0; i < burst_count; i++) begin
      spec.erase_first.push_back(burst_first[i]);
      spec.erase_length.push_back(burst_length[i]);
    end
  endfunction

  function int longest_burst();
    int longest;
    longest = 0;
    for (int i = 0; i < burst_count; i++) if (burst_length[i] > longest) longest = burst_length[i];
    return longest;
  endfunction

  function string describe();
    string bursts;
    bursts = "";
    for (int i = 0; i < burst_count; i++) bursts = {bursts, $sformatf(" %0d+%0d", burst_first[i], burst_length[i])};
    return $sformatf("block %0d: %0s %0.2f dB, bursts%0s, %0d gaps, marker %0s, slip %0d, %0s%0s", index, band.name(),
                     ebn0_cdb / 100.0, burst_count == 0 ? " none" : bursts, gap_count, marker.name(), slip_lanes,
                     cross_mode.name(), false_marker ? ", false marker" : "");
  endfunction
endclass

// One register write: which register, its value, and for a timed write its cycle
class imt_reg_txn;
  // Set by the caller, with at_cycle -1 for an untimed write
  imt_write_group_e group;
  bit [63:0]        align;
  int               at_cycle = -1;

  rand imt_write_e  target;
  rand int          index;
  rand bit [4:0]    clip;
  rand bit [4:0]    beta_scale;
  rand bit [4:0]    alpha;
  rand bit [4:0]    beta;
  rand bit          early;
  rand bit [4:0]    gain;
  rand bit [3:0]    floor_value;
  rand bit [14:0]   erase_limit;
  rand bit [5:0]    threshold;
  rand bit [3:0]    lock_count;
  rand bit [3:0]    unlock_count;
  rand bit [3:0]    fail_limit;
  rand bit [6:0]    fail_dist;
  rand bit          align_high;

  bit [11:0]        address;
  bit [31:0]        data;

  constraint group_c {
    if (group == GROUP_TABLE) target inside {WRITE_MEAN, WRITE_ALPHA, WRITE_BETA};
    if (group == GROUP_SETTING) target inside {WRITE_CTRL, WRITE_COND, WRITE_FRAMER, WRITE_ALIGN};
  }
  constraint index_c {
    if (target == WRITE_MEAN) index inside {[0:15]};
    if (target == WRITE_ALPHA || target == WRITE_BETA) index inside {[0:4]};
    if (target != WRITE_MEAN && target != WRITE_ALPHA && target != WRITE_BETA) index == 0;
  }
  constraint table_c {
    clip inside {[4:31]};
    beta_scale inside {[8:24]};
    alpha inside {[4:16]};
    beta inside {[4:24]};
  }
  // Early termination stays on in most runs, so that blocks show every pass count
  constraint early_c { early dist {1 := 7, 0 := 1}; }

  // ERASE_LIMIT stays at or below its reset value, above which erasures can hide a wrong codeword
  constraint cond_c {
    gain inside {[5:14]};
    floor_value inside {[0:2]};
    erase_limit inside {[IMT_ERASE_LIM_DEFAULT / 2:IMT_ERASE_LIM_DEFAULT]};
  }

  // Keep the framer able to lock on the stream, and FAIL_DIST at its reset value
  constraint framer_c {
    threshold inside {[6:10]};
    lock_count inside {[1:4]};
    unlock_count inside {[1:6]};
    fail_limit inside {[0:5]};
    fail_dist == IMT_FAIL_DIST_DEFAULT;
  }

  // ALIGN is rewritten with its current value, because another word would stop every lock
  function void post_randomize();
    case (target)
      WRITE_MEAN: begin
        address = 12'h100 + 4 * index;
        data = {19'd0, beta_scale, 3'd0, clip};
      end
      WRITE_ALPHA: begin
        address = 12'h140 + 4 * index;
        data = {27'd0, alpha};
      end
      WRITE_BETA: begin
        address = 12'h160 + 4 * index;
        data = {27'd0, beta};
      end
      WRITE_CTRL: begin
        address = 12'h004;
        data = {31'd0, early};
      end
      WRITE_COND: begin
        address = 12'h014;
        data = {1'b0, erase_limit, 4'd0, floor_value, 3'd0, gain};
      end
      WRITE_FRAMER: begin
        address = 12'h010;
        data = {5'd0, fail_dist, fail_limit, unlock_count, lock_count, 2'd0, threshold};
      end
      default: begin
        address = align_high ? 12'h00C : 12'h008;
        data = align_high ? align[63:32] : align[31:0];
      end
    endcase
  endfunction

  function string describe();
    return $sformatf("%0s[%0d] 0x%03h = 0x%08h", target.name(), index, address, data);
  endfunction
endclass

// One background event: a write, a reset of one domain, or nothing
class imt_event_txn;
  rand imt_event_e kind;
  rand int         delay;
  rand int         domain;
  rand int         reset_length;

  constraint kind_weight_c { kind dist {EVENT_TABLE := 5, EVENT_SETTING := 3, EVENT_RESET := 1, EVENT_IDLE := 1}; }
  constraint delay_c { delay inside {[20:400]}; }

  // The receive reset drops blocks, so it comes less often than the other two
  constraint reset_c {
    domain dist {0 := 2, 1 := 1, 2 := 2};
    reset_length inside {[1:5]};
  }

  function string domain_name();
    return domain == 0 ? "presetn" : domain == 1 ? "rx_rst_n" : "tx_rst_n";
  endfunction
endclass
