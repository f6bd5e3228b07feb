// Pilot sequence dump of the reference model

module tb_crx_prbs_dump;
  import imt_crx_model_pkg::*;

  localparam int PILOTS = 300;
  localparam int PERIOD = 127;
  localparam bit [6:0] SEEDS[6] = '{7'h7f, 7'h01, 7'h40, 7'h5b, 7'h2e, 7'h35};

  initial begin
    string       path;
    int          fd;
    int          errors;
    int          lines;
    bit          bits[2*PILOTS];
    bit [1:0]    pilot;
    imt_crx_prbs prbs;

    errors = 0;
    lines = 0;
    if (!$value$plusargs("prbs_dump=%s", path)) begin
      $display("TEST FAILED: no +prbs_dump=FILE given");
      $finish;
    end
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("TEST FAILED: cannot write %s", path);
      $finish;
    end

    // Write one line per polynomial and seed: poly, seed, then the pilots (bit 0 for I)
    for (int poly = 0; poly < 2; poly++) begin
      foreach (SEEDS[s]) begin
        prbs = new(poly[0], SEEDS[s]);
        $fwrite(fd, "%0d %0d", poly, SEEDS[s]);
        for (int k = 0; k < PILOTS; k++) begin
          pilot = prbs.next_pilot();
          bits[2*k] = pilot[0];
          bits[2*k+1] = pilot[1];
          $fwrite(fd, " %0d", pilot);
        end
        $fwrite(fd, "\n");
        lines++;

        // Check the period of the bit sequence before the independent check runs
        for (int n = PERIOD; n < 2 * PILOTS; n++) begin
          if (bits[n] != bits[n-PERIOD]) errors++;
        end
      end
    end
    $fclose(fd);
    $display("tb_crx_prbs_dump: %0d sequences of %0d pilots written to %s", lines, PILOTS, path);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d bits break the period of 127", errors);
    $finish;
  end

endmodule
