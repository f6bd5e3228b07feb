// Receiver model

class imt_crx_model;
  localparam int OUT_RING = 64;

  imt_crx_in_model  in_unit;
  imt_crx_fir_model fir_unit;

  // Committed settings per commit interval, index (word >> 6) mod 4
  crx_cfg_t         pending;
  crx_cfg_t         epoch_cfg[4];

  // Word records
  crx_ext_word_t    ext_word;
  crx_sym_word_t    fir_word;

  // Output ring
  bit [CRX_LLR_BUS_W-1:0] out_llr[OUT_RING];
  bit [CRX_ERASE_GROUPS-1:0] out_erase[OUT_RING];
  int unsigned      out_index[OUT_RING];
  int               out_head;
  int               out_count;

  int               words_pushed;

  function new();
    in_unit = new();
    fir_unit = new();
    reset_registers();
    reset_datapath();
  endfunction

  function void reset_datapath();
    in_unit.reset();
    fir_unit.init_taps();
    out_head = 0;
    out_count = 0;
    words_pushed = 0;
  endfunction

  function void reset_registers();
  endfunction

  function void write_register(bit [11:0] addr, bit [31:0] data);
  endfunction

  function bit write_is_error(bit [11:0] addr);
    return 0;
  endfunction

  function bit [31:0] read_register(bit [11:0] addr);
    return 0;
  endfunction

  function bit locked();
    return 0;
  endfunction

  function int outputs_ready();
    return out_count;
  endfunction

  function void pop_output(output bit [799:0] llr, output bit [7:0] erase, output int unsigned word);
    if (out_count == 0) begin
      $error("model: pop_output with no output word ready");
      llr = '0;
      erase = '0;
      word = 0;
      return;
    end
    llr = out_llr[out_head];
    erase = out_erase[out_head];
    word = out_index[out_head];
    out_head = (out_head + 1) % OUT_RING;
    out_count--;
  endfunction

  // Accept one input word and run every stage it reaches
  function void push_word(bit [671:0] x, bit [671:0] y);
    int w;
    w = words_pushed;
    if (w == 0) epoch_cfg[0] = pending;
    in_unit.process(x, y, epoch_cfg[(w>>6)&3], ext_word);
    fir_unit.process(ext_word, fir_word);

    // Commit the pending settings at the last word of an interval
    if ((w & (CRX_COMMIT_WORDS - 1)) == CRX_COMMIT_WORDS - 1) begin
      epoch_cfg[((w>>6)+1)&3] = pending;
      pending.restart = 0;
      pending.tap_load = 0;
    end
    words_pushed++;
  endfunction
endclass
