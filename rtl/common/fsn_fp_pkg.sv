package fsn_fp_pkg;

  // working significand: hidden bit, 23 fraction bits, round bit, sticky bit
  localparam int unsigned SigWidth = 26;
  localparam int unsigned ExpWidth = 12;

  typedef logic [SigWidth-1:0] sig_t;
  typedef logic signed [ExpWidth-1:0] exp_t;

  function automatic logic [6:0] lzc64(logic [63:0] value);
    logic [6:0] count;
    count = 7'd64;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) begin
        count = 7'(63 - i);
      end
    end
    return count;
  endfunction

  // shift right so that exp can be taken as 0, folding lost bits into sticky
  function automatic sig_t denorm_sig(exp_t exp, sig_t sig);
    exp_t shift;
    sig_t shifted;
    sig_t lost;
    if (exp >= exp_t'(1)) begin
      return sig;
    end
    shift = exp_t'(1) - exp;
    if (shift >= exp_t'(SigWidth)) begin
      return {{(SigWidth - 1) {1'b0}}, |sig};
    end
    shifted = sig >> shift;
    lost = sig & ~({SigWidth{1'b1}} << shift);
    return {shifted[SigWidth-1:1], shifted[0] | (lost != '0)};
  endfunction

  function automatic exp_t denorm_exp(exp_t exp);
    return (exp >= exp_t'(1)) ? exp : '0;
  endfunction

  // exp is the biased field, 0 only when the hidden bit is clear, and sig leaves the hidden bit out
  function automatic logic [31:0] round_pack(logic sign, exp_t exp, logic [SigWidth-2:0] sig);
    logic increment;
    logic [30:0] magnitude;
    if (exp >= exp_t'(255)) begin
      return {sign, 8'hff, 23'd0};
    end
    increment = sig[1] && (sig[0] || sig[2]);
    magnitude = {exp[7:0], sig[24:2]} + 31'(increment);
    return {sign, magnitude};
  endfunction

endpackage
