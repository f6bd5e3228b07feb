// Functional coverage of the random tests

typedef enum int {LOCK_EVENT_NONE, LOCK_EVENT_MATCH, LOCK_EVENT_ACQUIRE, LOCK_EVENT_MISS, LOCK_EVENT_LOSS,
                  LOCK_EVENT_VERIFY_MISS} imt_lock_event_e;
typedef enum int {REG_WRITE_NONE, REG_WRITE_TABLE, REG_WRITE_SETTING, REG_WRITE_OTHER} imt_reg_write_e;

class imt_random_cov;
  // Block transaction
  int burst_class;
  int marker;
  int slip;
  int false_marker;
  int gap_count;
  int cross_mode;

  // Event transaction
  int event_kind;
  int write_target;
  int reset_domain;

  // Cycle events seen at the ports and in the model
  int erased;
  int lock_event;
  int reg_write;

  // Released block status
  int band;
  int passes;
  int clean;

  // Bin counts, printed as cover points because one simulator reports no covergroup figures
  int bin_hits [string];

  covergroup block_cg;
    band_cp: coverpoint band {
      bins clean = {SNR_CLEAN};
      bins high = {SNR_HIGH};
      bins mid = {SNR_MID};
      bins low = {SNR_LOW};
    }
    burst_cp: coverpoint burst_class {
      bins none = {0};
      bins short_burst = {1};
      bins up_to_256 = {2};
      bins past_256 = {3};
    }
    marker_cp: coverpoint marker {
      bins intact = {MARKER_INTACT};
      bins damaged = {MARKER_DAMAGED};
      bins broken = {MARKER_BROKEN};
    }
    slip_cp: coverpoint slip {
      bins none = {0};
      bins dropped = {1};
      bins inserted = {2};
    }
    false_marker_cp: coverpoint false_marker {
      bins none = {0};
      bins copy = {1};
    }
    gap_cp: coverpoint gap_count {
      bins none = {0};
      bins some[] = {[1:3]};
    }
    cross_mode_cp: coverpoint cross_mode {
      bins none = {CROSS_NONE};
      bins miss = {CROSS_MISS};
      bins slip = {CROSS_SLIP};
      bins match = {CROSS_MATCH};
    }
  endgroup

  covergroup event_cg;
    kind_cp: coverpoint event_kind {
      bins table_write = {EVENT_TABLE};
      bins setting_write = {EVENT_SETTING};
      bins reset = {EVENT_RESET};
      bins idle = {EVENT_IDLE};
    }
    target_cp: coverpoint write_target {
      bins mean = {WRITE_MEAN};
      bins alpha = {WRITE_ALPHA};
      bins beta = {WRITE_BETA};
      bins ctrl = {WRITE_CTRL};
      bins cond = {WRITE_COND};
      bins framer = {WRITE_FRAMER};
      bins align = {WRITE_ALIGN};
    }
    domain_cp: coverpoint reset_domain {
      bins presetn = {0};
      bins rx_rst_n = {1};
      bins tx_rst_n = {2};
    }
  endgroup

  covergroup cycle_cg;
    erase_cp: coverpoint erased {
      bins none = {0};
      bins flagged = {1};
    }
    lock_cp: coverpoint lock_event {
      bins none = {LOCK_EVENT_NONE};
      bins match = {LOCK_EVENT_MATCH};
      bins acquire = {LOCK_EVENT_ACQUIRE};
      bins miss = {LOCK_EVENT_MISS};
      bins loss = {LOCK_EVENT_LOSS};
      bins verify_miss = {LOCK_EVENT_VERIFY_MISS};
    }
    write_cp: coverpoint reg_write {
      bins none = {REG_WRITE_NONE};
      bins table_write = {REG_WRITE_TABLE};
      bins setting = {REG_WRITE_SETTING};
      bins other = {REG_WRITE_OTHER};
    }
    erase_lock_write: cross erase_cp, lock_cp, write_cp;
  endgroup

  covergroup release_cg;
    band_cp: coverpoint band {
      bins clean = {SNR_CLEAN};
      bins high = {SNR_HIGH};
      bins mid = {SNR_MID};
      bins low = {SNR_LOW};
    }
    passes_cp: coverpoint passes {
      bins p3 = {3};
      bins p4 = {4};
      bins p5 = {5};
      bins p6 = {6};
    }
    clean_cp: coverpoint clean {
      bins flagged = {0};
      bins clean = {1};
    }
    band_passes_clean: cross band_cp, passes_cp, clean_cp;
  endgroup

  function new();
    block_cg = new();
    event_cg = new();
    cycle_cg = new();
    release_cg = new();
    clear_bins();
  endfunction

  // Bin names, in the order of the covergroups
  static function string band_name(int value);
    case (value)
      SNR_CLEAN: return "clean";
      SNR_HIGH: return "high";
      SNR_MID: return "mid";
      default: return "low";
    endcase
  endfunction

  static function string burst_name(int value);
    case (value)
      0: return "none";
      1: return "short_burst";
      2: return "up_to_256";
      default: return "past_256";
    endcase
  endfunction

  static function string marker_name(int value);
    case (value)
      MARKER_INTACT: return "intact";
      MARKER_DAMAGED: return "damaged";
      default: return "broken";
    endcase
  endfunction

  static function string slip_name(int value);
    case (value)
      0: return "none";
      1: return "dropped";
      default: return "inserted";
    endcase
  endfunction

  static function string cross_mode_name(int value);
    case (value)
      CROSS_NONE: return "none";
      CROSS_MISS: return "miss";
      CROSS_SLIP: return "slip";
      default: return "match";
    endcase
  endfunction

  static function string kind_name(int value);
    case (value)
      EVENT_TABLE: return "table_write";
      EVENT_SETTING: return "setting_write";
      EVENT_RESET: return "reset";
      default: return "idle";
    endcase
  endfunction

  static function string target_name(int value);
    case (value)
      WRITE_MEAN: return "mean";
      WRITE_ALPHA: return "alpha";
      WRITE_BETA: return "beta";
      WRITE_CTRL: return "ctrl";
      WRITE_COND: return "cond";
      WRITE_FRAMER: return "framer";
      default: return "align";
    endcase
  endfunction

  static function string domain_name(int value);
    return value == 0 ? "presetn" : value == 1 ? "rx_rst_n" : "tx_rst_n";
  endfunction

  static function string erase_name(int value);
    return value ? "flagged" : "none";
  endfunction

  static function string lock_name(int value);
    case (value)
      LOCK_EVENT_NONE: return "none";
      LOCK_EVENT_MATCH: return "match";
      LOCK_EVENT_ACQUIRE: return "acquire";
      LOCK_EVENT_MISS: return "miss";
      LOCK_EVENT_LOSS: return "loss";
      default: return "verify_miss";
    endcase
  endfunction

  static function string write_name(int value);
    case (value)
      REG_WRITE_NONE: return "none";
      REG_WRITE_TABLE: return "table_write";
      REG_WRITE_SETTING: return "setting";
      default: return "other";
    endcase
  endfunction

  static function string passes_name(int value);
    return $sformatf("p%0d", value);
  endfunction

  static function string clean_name(int value);
    return value ? "clean" : "flagged";
  endfunction

  // Enter every bin at zero, so that a bin never hit is printed too
  function void clear_bins();
    for (int v = 0; v < 4; v++) bin_hits[{"snr_band.", band_name(v)}] = 0;
    for (int v = 0; v < 4; v++) bin_hits[{"burst.", burst_name(v)}] = 0;
    for (int v = 0; v < 3; v++) bin_hits[{"marker.", marker_name(v)}] = 0;
    for (int v = 0; v < 3; v++) bin_hits[{"slip.", slip_name(v)}] = 0;
    bin_hits["false_marker.none"] = 0;
    bin_hits["false_marker.copy"] = 0;
    for (int v = 0; v < 4; v++) bin_hits[$sformatf("gaps.%0d", v)] = 0;
    for (int v = 0; v < 4; v++) bin_hits[{"cross_mode.", cross_mode_name(v)}] = 0;
    for (int v = 0; v < 4; v++) bin_hits[{"event.", kind_name(v)}] = 0;
    for (int v = 0; v < 7; v++) bin_hits[{"write_target.", target_name(v)}] = 0;
    for (int v = 0; v < 3; v++) bin_hits[{"reset_domain.", domain_name(v)}] = 0;
    for (int e = 0; e < 2; e++)
      for (int l = 0; l < 6; l++)
        for (int w = 0; w < 4; w++)
          bin_hits[{"erase_lock_write.", erase_name(e), ".", lock_name(l), ".", write_name(w)}] = 0;
    for (int b = 0; b < 4; b++)
      for (int p = 3; p <= 6; p++)
        for (int c = 0; c < 2; c++)
          bin_hits[{"band_passes_clean.", band_name(b), ".", passes_name(p), ".", clean_name(c)}] = 0;
  endfunction

  function void count(string name);
    if (!bin_hits.exists(name)) $error("coverage: no bin %0s", name);
    else bin_hits[name]++;
  endfunction

  function void sample_block(imt_block_txn t);
    int longest;
    longest = t.longest_burst();
    band = t.band;
    burst_class = (t.burst_count == 0) ? 0 : (longest <= 64) ? 1 : (longest <= 256) ? 2 : 3;
    marker = t.marker;
    slip = (t.slip_lanes < 0) ? 1 : (t.slip_lanes > 0) ? 2 : 0;
    false_marker = t.false_marker;
    gap_count = t.gap_count;
    cross_mode = t.cross_mode;
    block_cg.sample();
    count({"snr_band.", band_name(band)});
    count({"burst.", burst_name(burst_class)});
    count({"marker.", marker_name(marker)});
    count({"slip.", slip_name(slip)});
    count(false_marker ? "false_marker.copy" : "false_marker.none");
    count($sformatf("gaps.%0d", gap_count));
    count({"cross_mode.", cross_mode_name(cross_mode)});
  endfunction

  function void sample_event(imt_event_txn e, imt_reg_txn r);
    event_kind = e.kind;
    write_target = (r != null) ? r.target : -1;
    reset_domain = (e.kind == EVENT_RESET) ? e.domain : -1;
    event_cg.sample();
    count({"event.", kind_name(event_kind)});
    if (r != null) count({"write_target.", target_name(write_target)});
    if (e.kind == EVENT_RESET) count({"reset_domain.", domain_name(reset_domain)});
  endfunction

  // Timed writes of the crossed mode are writes too
  function void sample_write(imt_reg_txn r);
    write_target = r.target;
    count({"write_target.", target_name(write_target)});
  endfunction

  function void sample_cycle(bit erase_seen, imt_lock_event_e lock_seen, imt_reg_write_e write_seen);
    erased = erase_seen;
    lock_event = lock_seen;
    reg_write = write_seen;
    cycle_cg.sample();
    count({"erase_lock_write.", erase_name(erased), ".", lock_name(lock_event), ".", write_name(reg_write)});
  endfunction

  function void sample_release(imt_snr_band_e band_seen, int passes_seen, bit clean_seen);
    band = band_seen;
    passes = passes_seen;
    clean = clean_seen;
    release_cg.sample();
    count({"band_passes_clean.", band_name(band), ".", passes_name(passes), ".", clean_name(clean)});
  endfunction

  function int hits(string name);
    return bin_hits.exists(name) ? bin_hits[name] : 0;
  endfunction

  // Print every bin as a cover point, then the covergroup figures where the simulator has them
  function void report();
    foreach (bin_hits[name]) $display("cover %0s: %0d", name, bin_hits[name]);
    $display("covergroup block_cg %0.1f%%, event_cg %0.1f%%, cycle_cg %0.1f%%, release_cg %0.1f%%",
             block_cg.get_inst_coverage(), event_cg.get_inst_coverage(), cycle_cg.get_inst_coverage(),
             release_cg.get_inst_coverage());
  endfunction
endclass
