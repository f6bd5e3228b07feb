// Transmit row FIFO proof

module imt_tx_props (
    input wire         clk,
    input wire         rst_n,
    input wire         tx_in_valid,
    input wire [159:0] tx_in_data,
    input wire         tx_in_sob,
    input wire [ 63:0] cfg_align,
    input wire         probe,
    input wire         probe_b
);

  localparam integer FIFO_ROWS = 12;

  wire         tx_in_ready;
  wire         tx_in_eob;
  wire         tx_out_valid;
  wire [159:0] tx_out_data;
  wire         ev_tx_block;
  wire         ev_tx_underrun;
  wire         ev_tx_sync_err;
  wire         st_tx_in_step;

  imt_tx u_tx (
      .clk           (clk),
      .rst_n         (rst_n),
      .tx_in_valid   (tx_in_valid),
      .tx_in_ready   (tx_in_ready),
      .tx_in_data    (tx_in_data),
      .tx_in_sob     (tx_in_sob),
      .tx_in_eob     (tx_in_eob),
      .tx_out_valid  (tx_out_valid),
      .tx_out_data   (tx_out_data),
      .cfg_align     (cfg_align),
      .ev_tx_block   (ev_tx_block),
      .ev_tx_underrun(ev_tx_underrun),
      .ev_tx_sync_err(ev_tx_sync_err),
      .st_tx_in_step (st_tx_in_step)
  );

  wire [1:0] push_rows = u_tx.enc_push_rows;
  wire [1:0] pop_rows = u_tx.gb_pop_rows;
  wire [3:0] wr_ptr = u_tx.fifo_wr_q;
  wire [3:0] rd_ptr = u_tx.fifo_rd_q;

  // Start from reset
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) assume (!rst_n);
  end

  // Count rows in and out, and remember the last output valid
  reg [4:0] level;
  reg       valid_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      level      <= 5'd0;
      valid_seen <= 1'b0;
    end else begin
      level      <= level + push_rows - pop_rows;
      valid_seen <= tx_out_valid;
    end
  end

  // Follow one pushed row to the gearbox
  reg       track;
  reg       track_bit;
  reg [4:0] track_ahead;
  wire      track_take = !track && probe && (push_rows == 2'd2 || (push_rows == 2'd1 && !probe_b));
  wire      track_pop = track && (track_ahead < pop_rows);
  wire      track_read = (track_ahead == 5'd0) ? u_tx.fifo_rd_a[0] : u_tx.fifo_rd_b[0];

  always @(posedge clk) begin
    if (!rst_n || !started) begin
      track       <= 1'b0;
      track_bit   <= 1'b0;
      track_ahead <= 5'd0;
    end else if (track_take) begin
      track       <= 1'b1;
      track_bit   <= probe_b ? u_tx.enc_push_b[0] : u_tx.enc_push_a[0];
      track_ahead <= level + probe_b - pop_rows;
    end else if (track_pop) begin
      track <= 1'b0;
    end else if (track) begin
      track_ahead <= track_ahead - pop_rows;
    end
  end

  // Distance between the pointers, wrapped at the FIFO depth
  wire [4:0] ptr_span = (wr_ptr >= rd_ptr) ? wr_ptr - rd_ptr : wr_ptr + FIFO_ROWS - rd_ptr;

  // Check each property
  always @* begin
    if (rst_n && started) begin
`ifndef CHECK_DATA
      // the gearbox never pops a row that was not pushed
      assert (pop_rows <= level);

      // a push never overwrites a row not yet popped
      assert (level + push_rows - pop_rows <= FIFO_ROWS);

      // the pointers hold exactly the rows counted
      assert (ptr_span == level || (ptr_span == 5'd0 && level == FIFO_ROWS));

`endif

`ifdef CHECK_DATA
      // a row leaves once, in order, with its own data
      if (track_pop) assert (track_read == track_bit);
`else

      // the line runs without a gap once started
      if (valid_seen) assert (tx_out_valid);

      // the issue credit covers every row in the FIFO
      assert (u_tx.tx_credit_q <= FIFO_ROWS);
      assert (level <= u_tx.tx_credit_q);
`endif
    end
  end

endmodule
