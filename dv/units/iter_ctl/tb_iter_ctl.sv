// Iteration controller unit testbench

module tb_iter_ctl;

  `include "imt_params.vh"

  localparam int MAX_BLOCKS = 320;
  localparam int WATCHDOG = 200000;
  localparam int A_TO_EOB = IMT_FRM_DELAY + IMT_COND_DELAY;
  localparam int FRM_TO_CND = IMT_COND_DELAY;
  localparam int RO_OFFSET = IMT_DECODE_CYCLES - 2;
  localparam int REL_OFFSET = IMT_L_REL - IMT_OUT_REL_LAT;
  localparam int OUT_WR_LAT = 1;
  localparam int OUT_RD_LAST = 88;
  localparam int TA_MIN = A_TO_EOB + 5;
  localparam int TA_MAX = A_TO_EOB + 36;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Control inputs
  logic          frm_sob;
  logic          cnd_valid;
  logic          cnd_sob;
  logic [   7:0] cnd_sob_lane;
  logic          cnd_eob;
  logic [   7:0] cnd_eob_lane;
  logic          cnd_blk_low_conf;
  logic [   4:0] cnd_blk_clip;
  logic [   4:0] cnd_blk_scale;
  logic          cnd_blk_lock_lost;
  logic          cnd_blk_marker_miss;
  logic [   2:0] cnd_blk_epoch;
  logic          cfg_early_term;
  logic [  63:0] cfg_align;
  logic [   6:0] cfg_fail_dist;
  logic [  24:0] cfg_alpha;
  logic [  24:0] cfg_beta;

  // Lane side
  wire           siso_in_valid;
  wire           siso_in_ctx;
  wire           siso_in_col;
  wire  [   3:0] siso_in_group;
  wire  [   2:0] siso_in_pass;
  wire  [   4:0] siso_in_alpha;
  wire  [   4:0] siso_in_beta;
  wire  [   4:0] siso_in_clip;
  wire  [1023:0] siso_in_r_sign;
  wire  [5119:0] siso_in_r_mag;
  wire  [1023:0] siso_in_c_sign;
  wire  [4095:0] siso_in_c_mag;
  logic          siso_out_valid;
  logic          siso_out_ctx;
  logic          siso_out_col;
  logic [   3:0] siso_out_group;
  logic [   2:0] siso_out_pass;
  logic [1023:0] siso_out_r_sign;
  logic [5119:0] siso_out_r_mag;
  logic [1023:0] siso_out_dec;
  logic [1023:0] siso_out_h;

  // Readout, release and output buffer
  wire           ro_start;
  wire           ro_ctx;
  wire           ro_oslot;
  wire  [   2:0] ro_passes;
  wire  [  63:0] ro_align;
  wire  [   6:0] ro_fail_dist;
  wire           ro_lock_lost;
  wire           ro_marker_miss;
  wire           ro_low_conf;
  wire  [   2:0] ro_epoch;
  wire  [   7:0] ro_seq;
  wire           rel_start;
  wire           rel_oslot;
  logic          ro_rd_en;
  logic          ro_rd_ctx;
  logic [   5:0] ro_rd_pair;
  wire  [ 255:0] ro_rd_dec;
  wire  [ 255:0] ro_rd_h;
  logic          obuf_wr_en;
  logic          obuf_wr_slot;
  logic [   5:0] obuf_wr_addr;
  logic [ 255:0] obuf_wr_data;
  logic          obuf_rd_en;
  logic          obuf_rd_slot;
  logic [   5:0] obuf_rd_addr;
  wire  [ 255:0] obuf_rd_data;

  // Between the two units
  wire           wb_rd_ctx;
  wire           wb_rd_col;
  wire  [   3:0] wb_rd_group;
  wire           wb_rd_c_as_r;
  wire  [   4:0] ld_free_ctx0;
  wire  [   4:0] ld_free_ctx1;
  wire           ld_done;
  wire           ld_done_ctx;

  imt_iter_ctl dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .frm_sob            (frm_sob),
      .cnd_eob            (cnd_eob),
      .cnd_blk_low_conf   (cnd_blk_low_conf),
      .cnd_blk_clip       (cnd_blk_clip),
      .cnd_blk_scale      (cnd_blk_scale),
      .cnd_blk_lock_lost  (cnd_blk_lock_lost),
      .cnd_blk_marker_miss(cnd_blk_marker_miss),
      .cnd_blk_epoch      (cnd_blk_epoch),
      .cfg_early_term     (cfg_early_term),
      .cfg_align          (cfg_align),
      .cfg_fail_dist      (cfg_fail_dist),
      .cfg_alpha          (cfg_alpha),
      .cfg_beta           (cfg_beta),
      .siso_in_valid      (siso_in_valid),
      .siso_in_ctx        (siso_in_ctx),
      .siso_in_col        (siso_in_col),
      .siso_in_group      (siso_in_group),
      .siso_in_pass       (siso_in_pass),
      .siso_in_alpha      (siso_in_alpha),
      .siso_in_beta       (siso_in_beta),
      .siso_in_clip       (siso_in_clip),
      .siso_out_valid     (siso_out_valid),
      .siso_out_ctx       (siso_out_ctx),
      .siso_out_col       (siso_out_col),
      .siso_out_group     (siso_out_group),
      .siso_out_pass      (siso_out_pass),
      .siso_out_dec       (siso_out_dec),
      .ro_start           (ro_start),
      .ro_ctx             (ro_ctx),
      .ro_oslot           (ro_oslot),
      .ro_passes          (ro_passes),
      .ro_align           (ro_align),
      .ro_fail_dist       (ro_fail_dist),
      .ro_lock_lost       (ro_lock_lost),
      .ro_marker_miss     (ro_marker_miss),
      .ro_low_conf        (ro_low_conf),
      .ro_epoch           (ro_epoch),
      .ro_seq             (ro_seq),
      .rel_start          (rel_start),
      .rel_oslot          (rel_oslot),
      .wb_rd_ctx          (wb_rd_ctx),
      .wb_rd_col          (wb_rd_col),
      .wb_rd_group        (wb_rd_group),
      .wb_rd_c_as_r       (wb_rd_c_as_r),
      .ld_free_ctx0       (ld_free_ctx0),
      .ld_free_ctx1       (ld_free_ctx1),
      .ld_done            (ld_done),
      .ld_done_ctx        (ld_done_ctx)
  );

  imt_blk_buf u_blk_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .cnd_valid      (cnd_valid),
      .cnd_c_sign     (160'd0),
      .cnd_c_mag      (640'd0),
      .cnd_sob        (cnd_sob),
      .cnd_sob_lane   (cnd_sob_lane),
      .cnd_eob        (cnd_eob),
      .cnd_eob_lane   (cnd_eob_lane),
      .siso_in_r_sign (siso_in_r_sign),
      .siso_in_r_mag  (siso_in_r_mag),
      .siso_in_c_sign (siso_in_c_sign),
      .siso_in_c_mag  (siso_in_c_mag),
      .siso_out_valid (siso_out_valid),
      .siso_out_ctx   (siso_out_ctx),
      .siso_out_col   (siso_out_col),
      .siso_out_group (siso_out_group),
      .siso_out_pass  (siso_out_pass),
      .siso_out_r_sign(siso_out_r_sign),
      .siso_out_r_mag (siso_out_r_mag),
      .siso_out_dec   (siso_out_dec),
      .siso_out_h     (siso_out_h),
      .ro_rd_en       (ro_rd_en),
      .ro_rd_ctx      (ro_rd_ctx),
      .ro_rd_pair     (ro_rd_pair),
      .ro_rd_dec      (ro_rd_dec),
      .ro_rd_h        (ro_rd_h),
      .obuf_wr_en     (obuf_wr_en),
      .obuf_wr_slot   (obuf_wr_slot),
      .obuf_wr_addr   (obuf_wr_addr),
      .obuf_wr_data   (obuf_wr_data),
      .obuf_rd_en     (obuf_rd_en),
      .obuf_rd_slot   (obuf_rd_slot),
      .obuf_rd_addr   (obuf_rd_addr),
      .obuf_rd_data   (obuf_rd_data),
      .wb_rd_ctx      (wb_rd_ctx),
      .wb_rd_col      (wb_rd_col),
      .wb_rd_group    (wb_rd_group),
      .wb_rd_c_as_r   (wb_rd_c_as_r),
      .ld_free_ctx0   (ld_free_ctx0),
      .ld_free_ctx1   (ld_free_ctx1),
      .ld_done        (ld_done),
      .ld_done_ctx    (ld_done_ctx)
  );

  imt_sched_checker #(
      .TA_MIN    (TA_MIN),
      .TA_MAX    (TA_MAX),
      .OUT_WR_LAT(OUT_WR_LAT)
  ) u_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .frm_sob       (frm_sob),
      .cnd_eob       (cnd_eob),
      .siso_in_valid (siso_in_valid),
      .siso_in_ctx   (siso_in_ctx),
      .siso_in_col   (siso_in_col),
      .siso_in_group (siso_in_group),
      .siso_in_pass  (siso_in_pass),
      .siso_out_valid(siso_out_valid),
      .siso_out_ctx  (siso_out_ctx),
      .siso_out_group(siso_out_group),
      .siso_out_pass (siso_out_pass),
      .ibuf_wr       (u_blk_buf.asm_wr_en),
      .ibuf_rd       (u_blk_buf.u_ibuf.ld_go),
      .ld_wr_en      (u_blk_buf.ld_wr_en),
      .ld_wr_ctx     (u_blk_buf.ld_wr_ctx),
      .ld_wr_word    (u_blk_buf.ld_wr_word),
      .ld_done       (ld_done),
      .ld_done_ctx   (ld_done_ctx),
      .rd_entry      (u_blk_buf.u_work.rd_entry),
      .wr_entry      (u_blk_buf.u_work.wr_entry),
      .ctl_admit     (dut.admit),
      .ctl_step      (dut.step_pass),
      .ro_start      (ro_start),
      .ro_ctx        (ro_ctx),
      .ro_oslot      (ro_oslot),
      .ro_rd_en      (ro_rd_en),
      .ro_rd_ctx     (ro_rd_ctx),
      .ro_rd_pair    (ro_rd_pair),
      .rel_start     (rel_start),
      .rel_oslot     (rel_oslot),
      .obuf_wr_en    (obuf_wr_en),
      .obuf_wr_slot  (obuf_wr_slot),
      .obuf_rd_en    (obuf_rd_en),
      .obuf_rd_slot  (obuf_rd_slot)
  );

  // Independent component encoder, g(x) = x^7 + x^3 + 1
  function automatic bit [127:0] encode(bit [119:0] message);
    bit [  6:0] rem;
    bit [127:0] word;
    rem = '0;
    for (int j = 0; j < 120; j++) begin
      bit feedback;
      word[j] = message[j];
      feedback = message[j] ^ rem[6];
      rem = {rem[5:0], 1'b0};
      if (feedback) rem ^= 7'b0001001;
    end
    for (int k = 0; k < 7; k++) word[120+k] = rem[6-k];
    word[127] = ^word[126:0];
    return word;
  endfunction

  function automatic bit [127:0] random_codeword();
    bit [119:0] message;
    for (int k = 0; k < 120; k += 30) message[k+:30] = $urandom;
    return encode(message);
  endfunction

  // One expected block
  typedef struct {
    int        a;
    int        t;
    bit        et;
    bit [63:0] align;
    bit [6:0]  fail_dist;
    bit [24:0] alpha;
    bit [24:0] beta;
    bit [4:0]  clip;
    bit [4:0]  scale;
    bit        low_conf;
    bit        lock_lost;
    bit        miss;
    bit [2:0]  epoch;
    int        converge;
    int        passes;
    int        issued;
    bit        spaced_204;
  } block_t;

  block_t         blk           [MAX_BLOCKS];
  bit     [127:0] prod_u        [MAX_BLOCKS] [  2];
  bit     [127:0] prod_v        [MAX_BLOCKS] [  2];
  int             err_pos       [MAX_BLOCKS] [  7];
  bit     [127:0] blk_h         [MAX_BLOCKS] [128];

  int             cycle;
  int             errors;
  int             base;
  int             n_sob;
  int             n_eob;
  int             n_admit;
  int             n_ro;
  int             n_rel;
  int             n_released_ok;
  int             ctx_block     [         2];
  int             passes_seen   [         7];
  int             ta_min_204;
  int             ta_max_204;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $error("iter_ctl: cycle %0d %s", cycle, what);
  endtask

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("iter_ctl: watchdog expired after %0d cycles", WATCHDOG);
    $display("TEST FAILED");
    $finish;
  end

  function automatic bit dec_bit(int b, int m, int r, int c);
    bit value;
    value = (prod_u[b][0][r] & prod_v[b][0][c]) ^ (prod_u[b][1][r] & prod_v[b][1][c]);
    if (m < blk[b].converge && err_pos[b][m] == r * 128 + c) value = !value;
    return value;
  endfunction

  function automatic int expected_passes(int b);
    if (!blk[b].et) return 6;
    for (int m = 3; m <= 5; m++) if (m >= blk[b].converge) return m;
    return 6;
  endfunction

  // Settings change every cycle, so sampling at S is checked
  always @(posedge clk) begin
    cfg_early_term      <= ($urandom_range(3) != 0);
    cfg_align           <= {$urandom, $urandom};
    cfg_fail_dist       <= 7'($urandom);
    cfg_alpha           <= 25'($urandom);
    cfg_beta            <= 25'($urandom);
    cnd_blk_low_conf    <= $urandom;
    cnd_blk_clip        <= 5'($urandom);
    cnd_blk_scale       <= 5'($urandom);
    cnd_blk_lock_lost   <= $urandom;
    cnd_blk_marker_miss <= $urandom;
    cnd_blk_epoch       <= 3'($urandom);
  end

  // Record what each block sampled
  always @(posedge clk) begin
    if (rst_n && frm_sob) begin
      int b;
      b = base + n_sob;
      blk[b].et    = cfg_early_term;
      blk[b].align = cfg_align;
      blk[b].fail_dist = cfg_fail_dist;
      blk[b].alpha = cfg_alpha;
      blk[b].beta  = cfg_beta;
      n_sob++;
    end
    if (rst_n && cnd_eob) begin
      int b;
      b                 = base + n_eob;
      blk[b].a          = cycle - A_TO_EOB;
      blk[b].clip       = cnd_blk_clip;
      blk[b].scale      = cnd_blk_scale;
      blk[b].low_conf   = cnd_blk_low_conf;
      blk[b].lock_lost  = cnd_blk_lock_lost;
      blk[b].miss       = cnd_blk_marker_miss;
      blk[b].epoch      = cnd_blk_epoch;
      blk[b].spaced_204 = (n_eob >= 2) && (blk[b].a - blk[b-2].a == 2 * IMT_BLK_MIN_GAP);
      n_eob++;
    end
  end

  // Conditioned stream built ahead, frm_sob three cycles before cnd_sob
  typedef struct {
    bit       valid;
    bit       sob;
    bit [7:0] sob_lane;
    bit       eob;
    bit [7:0] eob_lane;
  } word_t;

  word_t plan[$];

  task automatic plan_blocks(int count, bit tight, int first_gap);
    longint lane;
    longint ends  [$];
    longint starts[$];
    longint last;
    lane = first_gap;
    for (int k = 0; k < count; k++) begin
      int b;
      int gap;
      b = base + n_sob + (starts.size());
      if (k > 0) begin
        if (tight) gap = 0;
        else
          case ($urandom_range(
              4
          ))
            0: gap = 0;
            1: gap = $urandom_range(160, 1);
            2: gap = $urandom_range(3000, 200);
            default: gap = $urandom_range(40000, 5000);
          endcase
        lane += gap;
      end
      starts.push_back(lane);
      lane += IMT_BLOCK_BITS;
      ends.push_back(lane - 1);
    end
    last = lane + 160 * 40;
    for (longint w = 0; w * 160 < last; w++) begin
      word_t word;
      word = '{default: 0};
      word.valid = 1'b1;
      if (starts.size() > 0 && starts[0] < (w + 1) * 160) begin
        word.sob = 1'b1;
        word.sob_lane = 8'(starts[0] - w * 160);
        void'(starts.pop_front());
      end
      if (ends.size() > 0 && ends[0] < (w + 1) * 160) begin
        word.eob = 1'b1;
        word.eob_lane = 8'(ends[0] - w * 160);
        void'(ends.pop_front());
      end
      if (!tight) while ($urandom_range(7) == 0) plan.push_back('{default: 0});
      plan.push_back(word);
    end
  endtask

  // Drive the plan; aborted by a reset
  bit abort_stream;

  task automatic drive_plan();
    int n;
    n = plan.size();
    for (int i = -FRM_TO_CND; i < n; i++) begin
      @(posedge clk);
      if (abort_stream) break;
      frm_sob <= (i + FRM_TO_CND < n) ? plan[i+FRM_TO_CND].sob : 1'b0;
      if (i >= 0) begin
        cnd_valid    <= plan[i].valid;
        cnd_sob      <= plan[i].sob;
        cnd_sob_lane <= plan[i].sob_lane;
        cnd_eob      <= plan[i].eob;
        cnd_eob_lane <= plan[i].eob_lane;
      end else begin
        cnd_valid <= 1'b0;
        cnd_sob   <= 1'b0;
        cnd_eob   <= 1'b0;
      end
    end
    plan.delete();
    frm_sob   <= 1'b0;
    cnd_valid <= 1'b0;
    cnd_sob   <= 1'b0;
    cnd_eob   <= 1'b0;
  endtask

  // Choose each block's decisions: converged from pass 1..5 or never
  task automatic prepare_blocks(int first, int count);
    for (int b = first; b < first + count; b++) begin
      int pick;
      pick = $urandom_range(5);
      blk[b].converge = (pick == 0) ? 1 : (pick == 5) ? 7 : pick + 1;
      for (int k = 0; k < 2; k++) begin
        prod_u[b][k] = random_codeword();
        prod_v[b][k] = random_codeword();
      end
      for (int m = 0; m < 7; m++) begin
        int pos;
        pos = $urandom_range(16383);

        // Put some errors on the overall parity row or column, whose syndrome is the parity bit alone
        case ($urandom_range(3))
          0: pos = 127 * 128 + pos % 128;
          1: pos = (pos / 128) * 128 + 127;
          default: ;
        endcase
        err_pos[b][m] = pos;
      end
      for (int r = 0; r < 128; r++) blk_h[b][r] = {$urandom, $urandom, $urandom, $urandom};
      blk[b].issued = 0;
    end
  endtask

  // Abstract SISO: 16 stages, decisions from the block's plan
  typedef struct {
    bit       valid;
    bit       ctx;
    bit       col;
    bit [3:0] group;
    bit [2:0] pass;
    int       b;
  } tag_t;

  tag_t lane_pipe[IMT_LANE_STAGES - 1];

  always @(posedge clk) begin
    tag_t tag;
    tag = '{default: 0};
    if (rst_n && siso_in_valid) begin
      int b;
      int m;
      m = siso_in_pass;
      if (m == 1 && siso_in_group == 4'd0) begin
        b = base + n_admit;
        n_admit++;
        ctx_block[siso_in_ctx] = b;
        blk[b].t = cycle;
        if (siso_in_ctx != b[0])
          fail($sformatf("block %0d admitted into context %0d", b, siso_in_ctx));
        if (blk[b].spaced_204) begin
          if (cycle - blk[b].a < ta_min_204) ta_min_204 = cycle - blk[b].a;
          if (cycle - blk[b].a > ta_max_204) ta_max_204 = cycle - blk[b].a;
        end
      end
      b = ctx_block[siso_in_ctx];
      if (siso_in_group == 4'd0) blk[b].issued++;
      if (siso_in_group == 4'd0 && cycle != blk[b].t + 32 * (m - 1)) begin
        fail($sformatf("block %0d pass %0d at T + %0d", b, m, cycle - blk[b].t));
      end
      if (m <= 5) begin
        bit [4:0] alpha;
        int beta;
        alpha = blk[b].alpha[(m-1)*5+:5];
        beta  = (blk[b].beta[(m-1)*5+:5] * blk[b].scale + 8) >> 4;
        if (beta > 31) beta = 31;
        if (siso_in_alpha !== alpha || siso_in_beta !== 5'(beta) || siso_in_clip !== blk[b].clip) begin
          fail($sformatf(
               "block %0d pass %0d parameters alpha %0d beta %0d clip %0d, want %0d %0d %0d",
               b,
               m,
               siso_in_alpha,
               siso_in_beta,
               siso_in_clip,
               alpha,
               beta,
               blk[b].clip
               ));
        end
      end
      if (wb_rd_c_as_r !== (m == 1)) fail("pass 1 does not read C as R");
      tag = '{
          valid: 1'b1,
          ctx: siso_in_ctx,
          col: siso_in_col,
          group: siso_in_group,
          pass: 3'(m),
          b: b
      };
    end
    lane_pipe[0] <= tag;
    for (int s = 1; s < IMT_LANE_STAGES - 1; s++) lane_pipe[s] <= lane_pipe[s-1];
  end

  // The last stage is the output register, filled from the stage before it
  always @(posedge clk) begin
    tag_t tag;
    tag = lane_pipe[IMT_LANE_STAGES-2];
    siso_out_valid <= tag.valid && rst_n;
    siso_out_ctx   <= tag.ctx;
    siso_out_col   <= tag.col;
    siso_out_group <= tag.group;
    siso_out_pass  <= tag.pass;
    if (tag.valid) begin
      for (int l = 0; l < 8; l++) begin
        for (int j = 0; j < 128; j++) begin
          int r;
          int c;
          r = tag.col ? j : 8 * tag.group + l;
          c = tag.col ? 8 * tag.group + l : j;
          siso_out_dec[l*128+j] <= dec_bit(tag.b, tag.pass, r, c);
          siso_out_h[l*128+j]   <= blk_h[tag.b][r][c];
        end
      end
    end
  end

  initial begin
    siso_out_r_sign = '0;
    siso_out_r_mag  = '0;
  end

  // Abstract output unit: reads pairs, fills the output buffer, streams on release

  task automatic check_ro(int b);
    if (cycle != blk[b].t + RO_OFFSET)
      fail($sformatf("block %0d readout at T + %0d", b, cycle - blk[b].t));
    blk[b].passes = expected_passes(b);
    passes_seen[blk[b].passes]++;
    if (ro_passes != 3'(blk[b].passes) || blk[b].issued != blk[b].passes) begin
      fail($sformatf(
           "block %0d ran %0d passes (issued %0d), want %0d (converged at %0d, early end %0d)",
           b,
           ro_passes,
           blk[b].issued,
           blk[b].passes,
           blk[b].converge,
           blk[b].et
           ));
    end
    if (ro_ctx != b[0] || ro_oslot != b[0] || ro_seq != 8'(b - base) || ro_align != blk[b].align ||
        ro_fail_dist != blk[b].fail_dist ||
        ro_lock_lost != blk[b].lock_lost || ro_marker_miss != blk[b].miss || ro_low_conf != blk[b].low_conf ||
        ro_epoch != blk[b].epoch) begin
      fail($sformatf("block %0d readout fields", b));
    end
  endtask

  initial begin
    ro_rd_en   = 1'b0;
    obuf_wr_en = 1'b0;
    obuf_rd_en = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && ro_start) begin
        int b;
        b = base + n_ro;
        n_ro++;
        check_ro(b);
        fork
          automatic int rb = b;
          readout_block(rb);
        join_none
      end
      if (rst_n && rel_start) begin
        int b;
        b = base + n_rel;
        n_rel++;
        if (cycle != blk[b].a + REL_OFFSET)
          fail($sformatf("block %0d released at A + %0d", b, cycle - blk[b].a + 4));
        if (rel_oslot != b[0]) fail($sformatf("block %0d released from slot %0d", b, rel_oslot));
        fork
          automatic int sb = b;
          stream_block(sb);
        join_none
      end
    end
  end

  bit [255:0] obuf_written[MAX_BLOCKS][60];

  int reset_epoch;

  // Output-buffer writes, keyed by the cycle that samples them
  typedef struct {
    bit         slot;
    bit [5:0]   addr;
    bit [255:0] data;
    int         epoch;
  } obuf_write_t;

  obuf_write_t obuf_write_plan[int];

  // Drive the planned writes from this process alone, because the readout pairs overlap in time
  always @(posedge clk) begin
    if (obuf_write_plan.exists(cycle + 1) && obuf_write_plan[cycle+1].epoch == reset_epoch) begin
      obuf_wr_en   <= 1'b1;
      obuf_wr_slot <= obuf_write_plan[cycle+1].slot;
      obuf_wr_addr <= obuf_write_plan[cycle+1].addr;
      obuf_wr_data <= obuf_write_plan[cycle+1].data;
    end else begin
      obuf_wr_en <= 1'b0;
    end
    if (obuf_write_plan.exists(cycle + 1)) obuf_write_plan.delete(cycle + 1);
  end

  // Compare one returned pair, then put its information bits into the output buffer
  task automatic check_pair(int b, int m, int k, int epoch);
    @(negedge clk);
    if (epoch != reset_epoch) return;
    for (int rr = 0; rr < 2; rr++) begin
      for (int c = 0; c < 128; c++) begin
        if (ro_rd_dec[rr*128+c] !== dec_bit(
                b, m, 2 * k + rr, c
            ) || (m >= 3 && ro_rd_h[rr*128+c] !== blk_h[b][2*k+rr][c])) begin
          fail($sformatf(
               "block %0d readout row %0d column %0d after %0d passes", b, 2 * k + rr, c, m));
          break;
        end
      end
    end
    if (k < 60) begin
      obuf_written[b][k] = {16'd0, ro_rd_dec[247:128], ro_rd_dec[119:0]};
      obuf_write_plan[cycle+OUT_WR_LAT] = '{
          slot: b[0],
          addr: 6'(k),
          data: obuf_written[b][k],
          epoch: epoch
      };
    end
  endtask

  task automatic readout_block(int b);
    int m;
    int epoch;
    m = blk[b].passes;
    epoch = reset_epoch;

    // Write the enable once per read burst, because Verilator can keep the earlier of two writes
    // made in one step of a timed loop
    ro_rd_en  <= 1'b1;
    ro_rd_ctx <= b[0];
    for (int k = 0; k < 64; k++) begin
      ro_rd_pair <= 6'(k);
      @(posedge clk);
      if (epoch != reset_epoch) break;
      fork
        automatic int kk = k;
        check_pair(b, m, kk, epoch);
      join_none
    end
    ro_rd_en <= 1'b0;
  endtask

  // Read the slot over the release window, the last word OUT_RD_LAST after word 0 is due
  task automatic stream_block(int b);
    int start;
    int epoch;
    start = cycle;
    epoch = reset_epoch;
    for (int w = 0; w < 60; w++) begin
      int due;
      due = start + 1 + (w * (OUT_RD_LAST + IMT_OUT_REL_LAT - 1)) / 59;
      while (cycle < due - 1) @(posedge clk);
      obuf_rd_en   <= 1'b1;
      obuf_rd_slot <= b[0];
      obuf_rd_addr <= 6'(w);
      @(posedge clk);
      obuf_rd_en <= 1'b0;
      if (epoch != reset_epoch) return;
      @(negedge clk);
      if (obuf_rd_data !== obuf_written[b][w])
        fail($sformatf("block %0d output-buffer word %0d", b, w));
    end
    n_released_ok++;
  endtask

  task automatic pulse_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    reset_epoch++;
    ro_rd_en   <= 1'b0;
    obuf_rd_en <= 1'b0;
    obuf_write_plan.delete();
    repeat (3) @(posedge clk);
    // Keep block numbers of a context even or odd across the reset
    base = ((base + n_sob + 1) / 2) * 2;
    n_sob = 0;
    n_eob = 0;
    n_admit = 0;
    n_ro = 0;
    n_rel = 0;
    rst_n <= 1'b1;
  endtask

  initial begin
    rst_n = 1'b0;
    frm_sob = 1'b0;
    cnd_valid = 1'b0;
    cnd_sob = 1'b0;
    cnd_eob = 1'b0;
    cnd_sob_lane = '0;
    cnd_eob_lane = '0;
    cycle = 0;
    errors = 0;
    base = 0;
    n_sob = 0;
    n_eob = 0;
    n_admit = 0;
    n_ro = 0;
    n_rel = 0;
    n_released_ok = 0;
    abort_stream = 1'b0;
    reset_epoch = 0;
    ta_min_204 = 1 << 30;
    ta_max_204 = -1;
    passes_seen = '{default: 0};
    prepare_blocks(0, MAX_BLOCKS);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Random spacings from 102 cycles up, valid gaps and reacquisition
    $display("iter_ctl: random spacings");
    plan_blocks(40, 1'b0, $urandom_range(159));
    drive_plan();
    repeat (600) @(posedge clk);

    // Receive reset in the middle of traffic, then a block from the first cycle after it
    $display("iter_ctl: receive reset under traffic");
    plan_blocks(6, 1'b1, $urandom_range(159));
    fork
      drive_plan();
      begin
        repeat ($urandom_range(700, 300)) @(posedge clk);
        abort_stream = 1'b1;
        pulse_reset();
        abort_stream = 1'b0;
      end
    join
    // Start a gap-free burst at every phase of the slot grid, so blocks two apart at 204 cycles
    // meet T - A at both ends of its range
    $display("iter_ctl: closest spacing, T - A across its range");
    for (int phase = 0; phase < 32; phase++) begin
      while (dut.slot_cnt != 5'(phase)) @(posedge clk);
      plan_blocks(6, 1'b1, 0);
      drive_plan();
      if (phase % 8 == 7)
        $display(
            "iter_ctl: burst %0d of 32, T - A at 204-cycle spacing so far %0d..%0d",
            phase + 1,
            ta_min_204,
            ta_max_204
        );
    end
    repeat (600) @(posedge clk);

    $display("iter_ctl: %0d blocks streamed out, passes run 3/4/5/6: %0d/%0d/%0d/%0d",
             n_released_ok, passes_seen[3], passes_seen[4], passes_seen[5], passes_seen[6]);
    $display("iter_ctl: at 204-cycle spacing T - A ranged %0d..%0d", ta_min_204, ta_max_204);
    if (ta_min_204 != TA_MIN || ta_max_204 != TA_MAX)
      fail("closest spacing did not reach both ends of T - A");
    if (n_rel != n_sob || n_ro != n_sob)
      fail($sformatf("%0d blocks, %0d readouts, %0d releases", n_sob, n_ro, n_rel));
    for (int m = 3; m <= 6; m++)
    if (passes_seen[m] == 0) fail($sformatf("no block ran %0d passes", m));
    if (errors == 0) $display("TEST PASSED");
    else begin
      $error("iter_ctl: %0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
