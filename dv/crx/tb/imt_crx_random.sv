// Constrained-random register writes and scenarios

typedef enum int {
  CRX_REG_KIND_SETTING,
  CRX_REG_KIND_RESTART,
  CRX_REG_KIND_TAP_STAGE,
  CRX_REG_KIND_TAP_LOAD,
  CRX_REG_KIND_FREEZE,
  CRX_REG_KIND_IRQ,
  CRX_REG_KIND_READ_ONLY,
  CRX_REG_KIND_UNMAPPED
} crx_reg_kind_e;

// One register write placed before an input word
class imt_crx_reg_write;
  rand crx_reg_kind_e kind;
  rand int            word;
  rand bit [11:0]     address;
  rand bit [31:0]     data;
  rand int            setting;
  rand bit [1:0]      slip_confirm;
  rand bit [3:0]      loss_limit;
  rand bit [7:0]      byte_value;
  rand bit [3:0]      nibble;

  constraint c_kind {
    kind dist {
      CRX_REG_KIND_SETTING := 50,
      CRX_REG_KIND_RESTART := 5,
      CRX_REG_KIND_TAP_STAGE := 10,
      CRX_REG_KIND_TAP_LOAD := 5,
      CRX_REG_KIND_FREEZE := 5,
      CRX_REG_KIND_IRQ := 10,
      CRX_REG_KIND_READ_ONLY := 10,
      CRX_REG_KIND_UNMAPPED := 5
    };
    word >= 0;
  }

  // Settings that keep the receiver able to lock: pilot rules, LLR scale, phase-search limit, saturation limit
  constraint c_setting_values {
    setting inside {[0 : 4]};
    slip_confirm inside {[1 : 3]};
    loss_limit inside {[2 : 8]};
    byte_value inside {[8 : 64]};
    nibble inside {[0 : 3]};
  }

  constraint c_unmapped {
    kind == CRX_REG_KIND_UNMAPPED -> address inside {[12'h05C : 12'h07C], [12'h09C : 12'h0FC], [12'h190 : 12'hFFC]};
    kind == CRX_REG_KIND_READ_ONLY -> address inside {12'h000, 12'h034, 12'h040, 12'h044, 12'h048, 12'h04C,
                                                      [12'h080 : 12'h098]};
    kind == CRX_REG_KIND_TAP_STAGE -> address inside {[12'h100 : 12'h18C]};
    address[1:0] == 0;
  }

  function void post_randomize();
    case (kind)
      CRX_REG_KIND_SETTING:
      case (setting)
        0: begin
          address = CRX_REG_PILOT;
          data = {16'd0, loss_limit, 2'd0, slip_confirm, CRX_LANE_MARGIN_DEFAULT};
        end
        1: begin
          address = CRX_REG_DEMAP;
          data = {20'd0, nibble, byte_value};
        end
        2: begin
          address = CRX_REG_PHASE;
          data = {24'd0, byte_value + 8'd32};
        end
        3: begin
          address = CRX_REG_INPUT;
          data = {9'd0, 7'(byte_value), CRX_LOS_THRESH_DEFAULT};
        end
        default: begin
          address = CRX_REG_PILOT;
          data = {16'd0, CRX_LOSS_LIMIT_DEFAULT, 2'd0, slip_confirm, CRX_LANE_MARGIN_DEFAULT};
        end
      endcase
      CRX_REG_KIND_RESTART: begin
        address = CRX_REG_CMD;
        data = 32'h1 << CRX_CMD_RESTART;
      end
      CRX_REG_KIND_TAP_LOAD: begin
        address = CRX_REG_CMD;
        data = 32'h1 << CRX_CMD_TAP_LOAD;
      end
      CRX_REG_KIND_FREEZE: begin
        address = CRX_REG_CTRL;
        data = {30'd0, nibble[0], 1'b0};
      end
      CRX_REG_KIND_IRQ: begin
        address = nibble[0] ? CRX_REG_IRQ_MASK : CRX_REG_IRQ_STATUS;
        data = {27'd0, 5'(byte_value)};
      end
      CRX_REG_KIND_TAP_STAGE: begin
        data = {4'd0, 12'($signed(byte_value) - 36), 4'd0, 12'($signed(byte_value) - 36)};
      end
      default: ;
    endcase
  endfunction

  function crx_write_kind_e cover_kind();
    case (kind)
      CRX_REG_KIND_SETTING, CRX_REG_KIND_FREEZE, CRX_REG_KIND_IRQ: return CRX_WRITE_SETTING;
      CRX_REG_KIND_RESTART, CRX_REG_KIND_TAP_LOAD: return CRX_WRITE_COMMAND;
      CRX_REG_KIND_TAP_STAGE: return CRX_WRITE_TAP;
      default: return CRX_WRITE_ERROR;
    endcase
  endfunction
endclass

// A random run: channel, gaps, events and writes, drawn once
class imt_crx_scenario;
  rand imt_crx_channel_cfg chan;
  rand int                 words;
  rand int                 gap_percent;
  rand int                 gap_max;
  rand int                 phase_jumps;
  rand int                 quarter_steps;
  rand int                 sample_slips;
  rand int                 los_events;
  rand int                 los_length;
  rand int                 saturation_events;
  rand int                 writes;
  rand bit                 crossing;
  rand int                 cross_boundary;
  rand int                 cross_lag;
  rand int                 quiet_start;

  imt_crx_channel_event    events[$];
  imt_crx_reg_write        reg_writes[$];
  int                      cross_word = -1;

  constraint c_length {
    words inside {[10000 : 11500]};
    quiet_start inside {[8800 : 9200]};
  }
  constraint c_gaps {
    gap_percent dist {
      0 := 3,
      [1 : 10] := 5,
      [11 : 40] := 2
    };
    gap_max inside {[1 : 6]};
  }
  constraint c_phase_jumps {
    phase_jumps inside {[0 : 3]};
    quarter_steps inside {[0 : 4]};
  }
  constraint c_sample_slips {sample_slips inside {[0 : 1]};}
  constraint c_los {
    los_events inside {[0 : 1]};
    los_length inside {[1 : 40]};
  }
  constraint c_saturation {saturation_events inside {[0 : 2]};}
  constraint c_writes {writes inside {[2 : 12]};}
  constraint c_cross {
    crossing dist {
      1 := 1,
      0 := 1
    };
    cross_boundary inside {[140 : 170]};
    cross_lag inside {[0 : 2]};
  }

  // Acquisition in a short test needs a benign channel
  constraint c_acquirable {
    chan.esn0_cdb inside {[1500 : 2600]};
    chan.dgd_dps inside {[0 : 300]};
    chan.rotation_krad_s inside {[0 : 50]};
    chan.freq_khz inside {[-300000 : 300000]};
    chan.linewidth_khz inside {[0 : 200]};
  }

  // A run with the frequency loop held needs a channel without offset
  constraint c_zero_offset {chan.freq_khz == 0;}

  function new();
    chan = new();
    c_zero_offset.constraint_mode(0);
  endfunction

  // Draw each event and write on its own, never per sample
  function void post_randomize();
    imt_crx_channel_event ev;
    imt_crx_reg_write wr;
    events.delete();
    reg_writes.delete();
    for (int i = 0; i < phase_jumps; i++) begin
      ev = new();
      if (!ev.randomize() with {
            kind == CRX_EV_PHASE_JUMP;
            word inside {[quiet_start : words - 50]};
            angle_mdeg inside {[-60000 : 60000]};
          })
        $fatal(1, "phase jump did not randomize");
      events.push_back(ev);
    end
    for (int i = 0; i < quarter_steps; i++) begin
      ev = new();
      if (!ev.randomize() with {
            kind == CRX_EV_PHASE_JUMP;
            word inside {[quiet_start : words - 50]};
            angle_mdeg inside {90000, -90000, 180000};
          })
        $fatal(1, "quarter step did not randomize");
      events.push_back(ev);
    end
    for (int i = 0; i < sample_slips; i++) begin
      ev = new();
      if (!ev.randomize() with {
            kind inside {CRX_EV_SAMPLE_DROP, CRX_EV_SAMPLE_REPEAT};
            word inside {[quiet_start : words - 50]};
          })
        $fatal(1, "sample slip did not randomize");
      events.push_back(ev);
    end
    for (int i = 0; i < los_events; i++) begin
      ev = new();
      if (!ev.randomize() with {
            kind == CRX_EV_LOS;
            word inside {[quiet_start : words - 100]};
            length == los_length;
          })
        $fatal(1, "loss of signal did not randomize");
      events.push_back(ev);
    end
    for (int i = 0; i < saturation_events; i++) begin
      ev = new();
      if (!ev.randomize() with {
            kind == CRX_EV_SATURATION;
            word inside {[quiet_start : words - 20]};
            length inside {[1 : 8]};
          })
        $fatal(1, "saturation burst did not randomize");
      events.push_back(ev);
    end
    for (int i = 0; i < writes; i++) begin
      wr = new();
      // Writes that stop or restart acquisition come after the quiet start, so that a run can lock first
      if (!wr.randomize() with {
            word inside {[0 : words - 10]};
            kind inside {CRX_REG_KIND_RESTART, CRX_REG_KIND_FREEZE, CRX_REG_KIND_TAP_LOAD} -> word >= quiet_start;
          })
        $fatal(1, "register write did not randomize");
      reg_writes.push_back(wr);
    end

    // Cross a setting write, a forced slip and a lock loss on one commit boundary word
    if (crossing && 64 * cross_boundary < words - 100) begin
      cross_word = 64 * cross_boundary;
      ev = new();
      ev.kind = CRX_EV_PHASE_JUMP;
      ev.word = cross_word;
      ev.sample = 0;
      ev.angle_mdeg = 50000;
      events.push_back(ev);
      ev = new();
      ev.kind = CRX_EV_LOS;
      ev.word = cross_word + cross_lag;
      ev.length = 4;
      events.push_back(ev);
      wr = new();
      if (!wr.randomize() with {
            kind == CRX_REG_KIND_SETTING;
            word == cross_word - 1 + cross_lag;
          })
        $fatal(1, "crossing write did not randomize");
      reg_writes.push_back(wr);
    end
  endfunction

  function void describe();
    $display("scenario: %0d words, gaps %0d%% up to %0d, %0d jumps, %0d quarter steps, %0d sample slips, %0d losses of signal, %0d saturation bursts, %0d writes, crossing at word %0d",
             words, gap_percent, gap_max, phase_jumps, quarter_steps, sample_slips, los_events, saturation_events,
             writes, cross_word);
    $display("channel: %s", chan.describe());
    foreach (events[i]) $display("  event %s", events[i].describe());
    foreach (reg_writes[i])
      $display("  write %s %03h = %08h before word %0d", reg_writes[i].kind.name(), reg_writes[i].address,
               reg_writes[i].data, reg_writes[i].word);
  endfunction
endclass
