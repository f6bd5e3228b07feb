// Block buffer unit testbench

module tb_blk_buf;

  localparam int BLOCKS = 24;
  localparam int WATCHDOG = 200000;
  localparam int A_TO_EOB = 11;
  localparam int LOAD_LATENCY = 15;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Stimulus and DUT ports
  logic          cnd_valid;
  logic [ 159:0] cnd_c_sign;
  logic [ 639:0] cnd_c_mag;
  logic          cnd_sob;
  logic [   7:0] cnd_sob_lane;
  logic          cnd_eob;
  logic [   7:0] cnd_eob_lane;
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
  logic          wb_rd_ctx;
  logic          wb_rd_col;
  logic [   3:0] wb_rd_group;
  logic          wb_rd_c_as_r;
  logic [   4:0] ld_free_ctx0;
  logic [   4:0] ld_free_ctx1;
  wire           ld_done;
  wire           ld_done_ctx;

  imt_blk_buf dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cnd_valid      (cnd_valid),
      .cnd_c_sign     (cnd_c_sign),
      .cnd_c_mag      (cnd_c_mag),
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

  // Reference contents
  typedef bit [4:0] cval_t;
  typedef bit [5:0] rval_t;

  cval_t blk_c   [BLOCKS][128][128];
  int    blk_a   [BLOCKS];
  int    blk_sob_lane [BLOCKS];
  rval_t ref_r   [2][128][128];
  bit    ref_dec [2][128][128];
  bit    ref_h   [2][128][128];
  bit    ref_r_ok [2];
  bit    ref_dh_ok [2];

  int cycle;
  int errors;
  int checks;
  int blocks_started;
  int loads_done;
  int ld_done_cycle [BLOCKS];
  bit free_held [2];
  int free_all_cycle [2];
  int blk_sob_cycle [BLOCKS];
  int strict_loads;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("blk_buf: cycle %0d %s", cycle, what);
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("blk_buf: watchdog expired after %0d cycles", WATCHDOG);
    $display("TEST FAILED");
    $finish;
  end

  // Conditioned stream with random block boundaries and valid gaps
  task automatic stream_blocks();
    cval_t lanes [$];
    int    starts [$];
    int    ends [$];
    int    next_block;
    int    pos;
    int    word_base;
    logic [159:0] word_sign;
    logic [639:0] word_mag;

    next_block = 0;
    word_base = 0;
    pos = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      int gap;
      case ($urandom_range(
          3
      ))
        0: gap = 0;
        1: gap = $urandom_range(8, 1);
        2: gap = $urandom_range(400, 100);
        default: gap = $urandom_range(159, 0);
      endcase
      if (b == 0) gap = $urandom_range(159, 0);
      for (int k = 0; k < gap; k++) lanes.push_back(cval_t'($urandom));
      starts.push_back(lanes.size());
      for (int r = 0; r < 128; r++) begin
        for (int c = 0; c < 128; c++) begin
          blk_c[b][r][c] = cval_t'($urandom);
          lanes.push_back(blk_c[b][r][c]);
        end
      end
      ends.push_back(lanes.size() - 1);
    end
    while (lanes.size() % 160 != 0) lanes.push_back(cval_t'($urandom));

    // Hold a block back until the buffer slot it reuses has been loaded
    for (int w = 0; w < lanes.size() / 160; w++) begin
      int lo;
      int hi;
      lo = w * 160;
      hi = lo + 159;
      while (starts.size() > 0 && starts[0] >= lo && starts[0] <= hi && next_block >= 2 &&
             loads_done < next_block - 1) begin
        @(posedge clk);
        cnd_valid <= 1'b0;
        cnd_sob   <= 1'b0;
        cnd_eob   <= 1'b0;
      end
      while ($urandom_range(
          9
      ) == 0) begin
        @(posedge clk);
        cnd_valid <= 1'b0;
        cnd_sob   <= 1'b0;
        cnd_eob   <= 1'b0;
      end
      for (int l = 0; l < 160; l++) begin
        word_sign[l]     = lanes[lo+l][4];
        word_mag[l*4+:4] = lanes[lo+l][3:0];
      end
      @(posedge clk);
      cnd_valid  <= 1'b1;
      cnd_sob    <= 1'b0;
      cnd_eob    <= 1'b0;
      cnd_c_sign <= word_sign;
      cnd_c_mag  <= word_mag;
      if (ends.size() > 0 && ends[0] >= lo && ends[0] <= hi) begin
        cnd_eob      <= 1'b1;
        cnd_eob_lane <= 8'(ends[0] - lo);
        blk_a[next_block-1] = cycle + 1 - A_TO_EOB;
        void'(ends.pop_front());
      end
      if (starts.size() > 0 && starts[0] >= lo && starts[0] <= hi) begin
        cnd_sob      <= 1'b1;
        cnd_sob_lane <= 8'(starts[0] - lo);
        blk_sob_lane[next_block]  = starts[0] - lo;
        blk_sob_cycle[next_block] = cycle + 1;
        void'(starts.pop_front());
        next_block++;
        blocks_started = next_block;
      end
    end
    @(posedge clk);
    cnd_valid <= 1'b0;
    cnd_sob   <= 1'b0;
    cnd_eob   <= 1'b0;
  endtask

  // Working-block port, one user at a time
  semaphore port = new(1);

  task automatic read_group(int ctx, bit col, int g, bit c_as_r, int blk, bit check_r);
    @(posedge clk);
    wb_rd_ctx    <= ctx[0];
    wb_rd_col    <= col;
    wb_rd_group  <= 4'(g);
    wb_rd_c_as_r <= c_as_r;
    @(negedge clk);
    checks++;
    for (int l = 0; l < 8; l++) begin
      for (int j = 0; j < 128; j++) begin
        int r;
        int c;
        int bit_index;
        cval_t want_c;
        rval_t want_r;
        rval_t got_r;
        r = col ? j : 8 * g + l;
        c = col ? 8 * g + l : j;
        bit_index = l * 128 + j;
        want_c = blk_c[blk][r][c];
        if ({siso_in_c_sign[bit_index], siso_in_c_mag[bit_index*4+:4]} !== want_c) begin
          fail($sformatf(
               "C of context %0d block %0d row %0d column %0d read %s group %0d",
               ctx,
               blk,
               r,
               c,
               col ? "column" : "row",
               g
               ));
        end
        got_r  = {siso_in_r_sign[bit_index], siso_in_r_mag[bit_index*5+:5]};
        want_r = c_as_r ? {want_c[4], 1'b0, want_c[3:0]} : ref_r[ctx][r][c];
        if ((c_as_r || check_r) && got_r !== want_r) begin
          fail($sformatf(
               "R of context %0d row %0d column %0d read %s group %0d",
               ctx,
               r,
               c,
               col ? "column" : "row",
               g
               ));
        end
      end
    end
  endtask

  // Build the lane words first and drive each with one write, because Verilator 5.052 drops
  // non-blocking writes to bit selects inside long loops of a timed task
  task automatic write_group(int ctx, bit col, int g, int pass);
    logic [1023:0] r_sign;
    logic [5119:0] r_mag;
    logic [1023:0] dec_word;
    logic [1023:0] h_word;
    for (int l = 0; l < 8; l++) begin
      for (int j = 0; j < 128; j++) begin
        int r;
        int c;
        rval_t value;
        bit dec;
        bit h;
        r = col ? j : 8 * g + l;
        c = col ? 8 * g + l : j;
        value = rval_t'($urandom);
        dec = $urandom;
        h = $urandom;
        r_sign[l*128+j]       = value[5];
        r_mag[(l*128+j)*5+:5] = value[4:0];
        dec_word[l*128+j]     = dec;
        h_word[l*128+j]       = h;
        if (pass <= 5) ref_r[ctx][r][c] = value;
        if (pass >= 3 && pass <= 5) ref_h[ctx][r][c] = h;
        if (pass >= 3) ref_dec[ctx][r][c] = dec;
      end
    end
    @(posedge clk);
    siso_out_valid  <= 1'b1;
    siso_out_ctx    <= ctx[0];
    siso_out_col    <= col;
    siso_out_group  <= 4'(g);
    siso_out_pass   <= 3'(pass);
    siso_out_r_sign <= r_sign;
    siso_out_r_mag  <= r_mag;
    siso_out_dec    <= dec_word;
    siso_out_h      <= h_word;
    @(posedge clk);
    siso_out_valid <= 1'b0;
  endtask

  task automatic readout(int ctx);
    for (int k = 0; k < 64; k++) begin
      @(posedge clk);
      ro_rd_en   <= 1'b1;
      ro_rd_ctx  <= ctx[0];
      ro_rd_pair <= 6'(k);
      @(posedge clk);
      ro_rd_en <= 1'b0;
      @(negedge clk);
      checks++;
      for (int rr = 0; rr < 2; rr++) begin
        for (int c = 0; c < 128; c++) begin
          if (ro_rd_dec[rr*128 + c] !== ref_dec[ctx][2*k + rr][c] ||
              ro_rd_h[rr*128 + c] !== ref_h[ctx][2*k + rr][c]) begin
            fail($sformatf("readout of context %0d row %0d column %0d", ctx, 2 * k + rr, c));
          end
        end
      end
    end
  endtask

  task automatic set_free(int ctx, int value);
    @(posedge clk);
    if (ctx == 0) ld_free_ctx0 <= 5'(value);
    else ld_free_ctx1 <= 5'(value);
  endtask

  // Check one loaded block, then hand its rows to the next load step by step
  task automatic serve_block(int blk);
    int ctx;
    ctx = blk % 2;
    wait (loads_done > blk);
    set_free(ctx, 0);
    if (free_all_cycle[ctx] <= blk_sob_cycle[blk]) begin
      strict_loads++;
      if (ld_done_cycle[blk] - blk_a[blk] != LOAD_LATENCY) begin
        fail($sformatf(
             "block %0d load finished %0d cycles after A", blk, ld_done_cycle[blk] - blk_a[blk]));
      end
    end
    port.get(1);
    $display("blk_buf: block %0d in context %0d, sob lane %0d, load done at A + %0d", blk, ctx,
             blk_sob_lane[blk], ld_done_cycle[blk] - blk_a[blk]);

    // A quick check of a few groups lets the next load trail its reception
    if ($urandom_range(2) == 0) begin
      for (int k = 0; k < 4; k++) read_group(ctx, $urandom, $urandom_range(15), 1'b0, blk, 1'b0);
      port.put(1);
      set_free(ctx, 16);
      free_all_cycle[ctx] = cycle;
      return;
    end

    // Read C as pass 1 does, then every group in both orientations
    for (int g = 0; g < 16; g++) read_group(ctx, 1'b0, g, 1'b1, blk, 1'b0);
    for (int g = 0; g < 16; g++) read_group(ctx, 1'b1, g, 1'b0, blk, 1'b0);

    // Write R, dec and h in one orientation and read them back in the other
    for (int round = 0; round < 2; round++) begin
      bit col;
      int pass;
      col  = $urandom;
      pass = (round == 0) ? $urandom_range(5, 3) : $urandom_range(6, 1);
      for (int g = 0; g < 16; g++) write_group(ctx, col, g, pass);
      for (int g = 0; g < 16; g++) read_group(ctx, !col, g, 1'b0, blk, 1'b1);
    end
    for (int g = 0; g < 16; g++) write_group(ctx, 1'b1, g, 6);
    readout(ctx);
    port.put(1);

    // Free the rows in order, the way pass 5 does, checking rows not yet freed
    free_held[ctx] = ($urandom_range(1) == 0);
    if (free_held[ctx]) begin
      for (int g = 0; g < 16; g++) begin
        set_free(ctx, g);
        repeat ($urandom_range(12)) @(posedge clk);
        port.get(1);
        for (int h = g; h < 16; h++)
        if (h == g || $urandom_range(3) == 0) read_group(ctx, 1'b0, h, 1'b0, blk, 1'b0);
        port.put(1);
      end
    end
    set_free(ctx, 16);
    free_all_cycle[ctx] = cycle;
  endtask

  always @(posedge clk) begin
    if (rst_n && ld_done) begin
      if (ld_done_ctx !== loads_done[0])
        fail($sformatf("load %0d done for context %0d", loads_done, ld_done_ctx));
      ld_done_cycle[loads_done] = cycle;
      loads_done <= loads_done + 1;
    end
  end

  // Output buffer against its own reference
  task automatic check_obuf();
    bit [255:0] ref_obuf[2][64];
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 64; k++) begin
        @(posedge clk);
        obuf_wr_en   <= 1'b1;
        obuf_wr_slot <= round[0];
        obuf_wr_addr <= 6'(k);
        for (int w = 0; w < 8; w++) obuf_wr_data[w*32+:32] <= $urandom;
        @(negedge clk);
        ref_obuf[round%2][k] = obuf_wr_data;
        if (round > 0) begin
          obuf_rd_en   <= 1'b1;
          obuf_rd_slot <= !round[0];
          obuf_rd_addr <= 6'(63 - k);
        end
        @(posedge clk);
        obuf_wr_en <= 1'b0;
        obuf_rd_en <= 1'b0;
        if (round > 0) begin
          @(negedge clk);
          checks++;
          if (obuf_rd_data !== ref_obuf[(round+1)%2][63-k])
            fail($sformatf("output buffer slot %0d word %0d", (round + 1) % 2, 63 - k));
        end
      end
    end
  endtask

  initial begin
    rst_n          = 1'b0;
    cnd_valid      = 1'b0;
    cnd_sob        = 1'b0;
    cnd_eob        = 1'b0;
    cnd_sob_lane   = '0;
    cnd_eob_lane   = '0;
    cnd_c_sign     = '0;
    cnd_c_mag      = '0;
    siso_out_valid = 1'b0;
    siso_out_ctx   = 1'b0;
    siso_out_col   = 1'b0;
    siso_out_group = '0;
    siso_out_pass  = '0;
    ro_rd_en       = 1'b0;
    ro_rd_ctx      = 1'b0;
    ro_rd_pair     = '0;
    obuf_wr_en     = 1'b0;
    obuf_rd_en     = 1'b0;
    obuf_wr_slot   = 1'b0;
    obuf_rd_slot   = 1'b0;
    obuf_wr_addr   = '0;
    obuf_rd_addr   = '0;
    obuf_wr_data   = '0;
    wb_rd_ctx      = 1'b0;
    wb_rd_col      = 1'b0;
    wb_rd_group    = '0;
    wb_rd_c_as_r   = 1'b0;
    ld_free_ctx0   = 5'd16;
    ld_free_ctx1   = 5'd16;
    cycle          = 0;
    errors         = 0;
    checks         = 0;
    loads_done     = 0;
    free_held      = '{1'b0, 1'b0};
    free_all_cycle = '{0, 0};
    strict_loads   = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    $display("blk_buf: output buffer");
    check_obuf();

    $display("blk_buf: %0d blocks through reception, load and both orientations", BLOCKS);
    fork
      stream_blocks();
      for (int b = 0; b < BLOCKS; b += 2) serve_block(b);
      for (int b = 1; b < BLOCKS; b += 2) serve_block(b);
    join

    repeat (10) @(posedge clk);
    $display("blk_buf: %0d group checks, %0d loads timed against A, %0d errors", checks,
             strict_loads, errors);
    if (errors == 0 && loads_done == BLOCKS && strict_loads >= 2) $display("TEST PASSED");
    else begin
      $error("blk_buf: %0d errors, %0d of %0d loads", errors, loads_done, BLOCKS);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
