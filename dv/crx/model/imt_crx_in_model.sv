// Input unit model

class imt_crx_in_model;
  int history_xi[CRX_HIST];
  int history_xq[CRX_HIST];
  int history_yi[CRX_HIST];
  int history_yq[CRX_HIST];
  int word_index;

  function new();
    reset();
  endfunction

  function void reset();
    for (int k = 0; k < CRX_HIST; k++) begin
      history_xi[k] = 0;
      history_xq[k] = 0;
      history_yi[k] = 0;
      history_yq[k] = 0;
    end
    word_index = 0;
  endfunction

  // Clip the most negative code
  static function int clip(bit [7:0] code, ref int saturated);
    int value;
    value = $signed(code);
    if (value == -128) begin
      saturated++;
      value = -127;
    end
    return value;
  endfunction

  // Accept one input word and form its extended word
  function void process(bit [CRX_WORD_W-1:0] in_x, bit [CRX_WORD_W-1:0] in_y, const ref crx_cfg_t cfg,
                        ref crx_ext_word_t ext);
    int saturated;
    saturated = 0;
    for (int k = 0; k < CRX_HIST; k++) begin
      ext.xi[k] = history_xi[k];
      ext.xq[k] = history_xq[k];
      ext.yi[k] = history_yi[k];
      ext.yq[k] = history_yq[k];
    end
    for (int k = 0; k < CRX_SAMPLES; k++) begin
      ext.xi[CRX_HIST+k] = clip(in_x[16*k+:8], saturated);
      ext.xq[CRX_HIST+k] = clip(in_x[16*k+8+:8], saturated);
      ext.yi[CRX_HIST+k] = clip(in_y[16*k+:8], saturated);
      ext.yq[CRX_HIST+k] = clip(in_y[16*k+8+:8], saturated);
    end
    for (int k = 0; k < CRX_HIST; k++) begin
      history_xi[k] = ext.xi[CRX_SAMPLES+k];
      history_xq[k] = ext.xq[CRX_SAMPLES+k];
      history_yi[k] = ext.yi[CRX_SAMPLES+k];
      history_yq[k] = ext.yq[CRX_SAMPLES+k];
    end
    ext.tag = word_index & 16'hffff;
    ext.sat_count = saturated;
    ext.flags = '0;
    ext.flags[CRX_WFLAG_SAT] = saturated > cfg.sat_limit;
    word_index++;
  endfunction
endclass
