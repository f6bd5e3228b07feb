// Equalizer model

class imt_crx_fir_model;
  // Applied taps, index 9f+k
  int tap_i[CRX_FILTERS*CRX_TAPS];
  int tap_q[CRX_FILTERS*CRX_TAPS];

  function new();
    init_taps();
  endfunction

  function void init_taps();
    for (int t = 0; t < CRX_FILTERS * CRX_TAPS; t++) begin
      tap_i[t] = 0;
      tap_q[t] = 0;
    end
    tap_i[CRX_F_XX*CRX_TAPS+CRX_TAP_CENTER] = CRX_TAP_ONE;
    tap_i[CRX_F_YY*CRX_TAPS+CRX_TAP_CENTER] = CRX_TAP_ONE;
  endfunction

  // Round half away from zero and saturate one sum
  static function int scale(int sum);
    int value;
    if (sum >= 0) value = (sum + (1 << (CRX_FIR_SHIFT - 1))) >>> CRX_FIR_SHIFT;
    else value = -(((1 << (CRX_FIR_SHIFT - 1)) - sum) >>> CRX_FIR_SHIFT);
    return crx_sat(value, CRX_SYM_MAX);
  endfunction

  // Filter one extended word into 21 symbols per polarization
  function void process(const ref crx_ext_word_t ext, ref crx_sym_word_t out);
    int acc_xi[CRX_SYMS];
    int acc_xq[CRX_SYMS];
    int acc_yi[CRX_SYMS];
    int acc_yq[CRX_SYMS];
    int s;
    int xx_i, xx_q, xy_i, xy_q, yx_i, yx_q, yy_i, yy_q;
    for (int j = 0; j < CRX_SYMS; j++) begin
      acc_xi[j] = 0;
      acc_xq[j] = 0;
      acc_yi[j] = 0;
      acc_yq[j] = 0;
    end
    for (int k = 0; k < CRX_TAPS; k++) begin
      xx_i = tap_i[CRX_F_XX*CRX_TAPS+k];
      xx_q = tap_q[CRX_F_XX*CRX_TAPS+k];
      xy_i = tap_i[CRX_F_XY*CRX_TAPS+k];
      xy_q = tap_q[CRX_F_XY*CRX_TAPS+k];
      yx_i = tap_i[CRX_F_YX*CRX_TAPS+k];
      yx_q = tap_q[CRX_F_YX*CRX_TAPS+k];
      yy_i = tap_i[CRX_F_YY*CRX_TAPS+k];
      yy_q = tap_q[CRX_F_YY*CRX_TAPS+k];
      for (int j = 0; j < CRX_SYMS; j++) begin
        s = 2 * j + 8 - k;
        acc_xi[j] += xx_i * ext.xi[s] - xx_q * ext.xq[s] + xy_i * ext.yi[s] - xy_q * ext.yq[s];
        acc_xq[j] += xx_i * ext.xq[s] + xx_q * ext.xi[s] + xy_i * ext.yq[s] + xy_q * ext.yi[s];
        acc_yi[j] += yx_i * ext.xi[s] - yx_q * ext.xq[s] + yy_i * ext.yi[s] - yy_q * ext.yq[s];
        acc_yq[j] += yx_i * ext.xq[s] + yx_q * ext.xi[s] + yy_i * ext.yq[s] + yy_q * ext.yi[s];
      end
    end
    for (int j = 0; j < CRX_SYMS; j++) begin
      out.xi[j] = scale(acc_xi[j]);
      out.xq[j] = scale(acc_xq[j]);
      out.yi[j] = scale(acc_yi[j]);
      out.yq[j] = scale(acc_yq[j]);
    end
    out.tag = ext.tag;
    out.flags = ext.flags;
  endfunction
endclass
