package crs_gf_pkg;

  localparam int unsigned GF_W = 10;

  typedef logic [GF_W-1:0] gf_t;

  // multiply by x, reduced by the field polynomial
  function automatic gf_t gf_xtime(input gf_t a, input int unsigned m, input int unsigned poly);
    gf_t result;
    gf_t poly_low;
    poly_low = gf_t'(poly) & gf_t'((1 << m) - 1);
    result   = gf_t'(a << 1) & gf_t'((1 << m) - 1);
    if (a[m-1]) result = result ^ poly_low;
    return result;
  endfunction

  // general product, also valid on signals when m and poly are constant
  function automatic gf_t gf_mul(input gf_t a, input gf_t b, input int unsigned m,
                                 input int unsigned poly);
    gf_t acc;
    gf_t shifted;
    acc = '0;
    shifted = a;
    for (int unsigned bit_idx = 0; bit_idx < GF_W; bit_idx++) begin
      if (bit_idx < m) begin
        if (b[bit_idx]) acc = acc ^ shifted;
        shifted = gf_xtime(shifted, m, poly);
      end
    end
    return acc;
  endfunction

  function automatic int unsigned gf_order(input int unsigned m);
    return (1 << m) - 1;
  endfunction

  // alpha^e for any integer e, alpha being x
  function automatic gf_t gf_alpha_pow(input longint e, input int unsigned m,
                                       input int unsigned poly);
    longint order;
    longint exponent;
    gf_t acc;
    gf_t base;
    order = longint'(gf_order(m));
    exponent = e % order;
    if (exponent < 0) exponent = exponent + order;
    acc  = gf_t'(1);
    base = gf_t'(2);
    while (exponent > 0) begin
      if (exponent[0]) acc = gf_mul(acc, base, m, poly);
      base = gf_mul(base, base, m, poly);
      exponent = exponent >> 1;
    end
    return acc;
  endfunction

  // inverse by a^(2^m - 2); constant use only
  function automatic gf_t gf_inv_const(input gf_t a, input int unsigned m, input int unsigned poly);
    gf_t acc;
    gf_t base;
    int unsigned exponent;
    acc = gf_t'(1);
    base = a;
    exponent = gf_order(m) - 1;
    while (exponent > 0) begin
      if (exponent[0]) acc = gf_mul(acc, base, m, poly);
      base = gf_mul(base, base, m, poly);
      exponent = exponent >> 1;
    end
    return acc;
  endfunction

  // discrete log of a nonzero element; constant use only
  function automatic int unsigned gf_log_const(input gf_t a, input int unsigned m,
                                               input int unsigned poly);
    gf_t acc;
    acc = gf_t'(1);
    for (int unsigned exponent = 0; exponent < gf_order(m); exponent++) begin
      if (acc == a) return exponent;
      acc = gf_xtime(acc, m, poly);
    end
    return 0;
  endfunction

endpackage
