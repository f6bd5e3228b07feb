// Theoretical error rates of Gray DP-16QAM on AWGN

class imt_crx_theory;
  // Gaussian tail Q(x) from erfc, Abramowitz and Stegun 7.1.26 (error below 1.5e-7)
  static function real q_function(real x);
    real z;
    real t;
    real erfc;
    bit negative;
    z = x / $sqrt(2.0);
    negative = z < 0.0;
    if (negative) z = -z;
    t = 1.0 / (1.0 + 0.3275911 * z);
    erfc = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027 + t * 1.061405429)))) *
        $exp(-z * z);
    if (negative) erfc = 2.0 - erfc;
    return erfc / 2.0;
  endfunction

  // Bit error rate at an Es/N0 in dB, levels -3, -1, 1, 3 per dimension
  static function real ber_16qam(real esn0_db);
    real sigma;
    real sign_error;
    real amplitude_error;
    sigma = $sqrt(5.0 / (10.0 ** (esn0_db / 10.0)));
    sign_error = 0.5 * (q_function(1.0 / sigma) + q_function(3.0 / sigma));
    amplitude_error = 0.5 * (q_function(1.0 / sigma) + q_function(3.0 / sigma)) +
        0.5 * (q_function(1.0 / sigma) - q_function(5.0 / sigma));
    return (sign_error + amplitude_error) / 2.0;
  endfunction

  // Probability that a data symbol of one polarization decides in a wrong quadrant
  static function real quadrant_error(real esn0_db);
    real sigma;
    real sign_error;
    sigma = $sqrt(5.0 / (10.0 ** (esn0_db / 10.0)));
    sign_error = 0.5 * (q_function(1.0 / sigma) + q_function(3.0 / sigma));
    return 1.0 - (1.0 - sign_error) * (1.0 - sign_error);
  endfunction

  // Smallest k with P(Binomial(n, p) >= k) below a bound
  static function int binomial_limit(int n, real p, real bound);
    real term;
    real tail;
    real terms[$];
    if (n <= 0) return 1;
    term = (1.0 - p) ** n;
    terms.push_back(term);
    for (int k = 1; k <= n; k++) begin
      term = term * (n - k + 1) / k * p / (1.0 - p);
      terms.push_back(term);
    end
    tail = 0.0;
    for (int k = n; k >= 0; k--) begin
      tail += terms[k];
      if (tail >= bound) return k + 1;
    end
    return 0;
  endfunction
endclass
