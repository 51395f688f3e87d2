package tb_tree_fp;

  // host binary64 arithmetic, one rounding per operation
  function automatic real f(logic [63:0] x);
    return $bitstoreal(x);
  endfunction

  function automatic logic [63:0] b(real x);
    return $realtobits(x);
  endfunction

  function automatic rf_pkg::rf_cplx_t cadd(rf_pkg::rf_cplx_t x, rf_pkg::rf_cplx_t y);
    return '{re: b(f(x.re) + f(y.re)), im: b(f(x.im) + f(y.im))};
  endfunction

  function automatic rf_pkg::rf_cplx_t csub(rf_pkg::rf_cplx_t x, rf_pkg::rf_cplx_t y);
    return '{re: b(f(x.re) - f(y.re)), im: b(f(x.im) - f(y.im))};
  endfunction

  function automatic rf_pkg::rf_cplx_t chalf(rf_pkg::rf_cplx_t x);
    return '{re: b(f(x.re) * 0.5), im: b(f(x.im) * 0.5)};
  endfunction

  function automatic rf_pkg::rf_cplx_t cmul(rf_pkg::rf_cplx_t x, rf_pkg::rf_cplx_t y);
    real p0;
    real p1;
    real p2;
    real p3;
    p0 = f(x.re) * f(y.re);
    p1 = f(x.im) * f(y.im);
    p2 = f(x.re) * f(y.im);
    p3 = f(x.im) * f(y.re);
    return '{re: b(p0 - p1), im: b(p2 + p3)};
  endfunction

  function automatic rf_pkg::rf_cplx_t conj(rf_pkg::rf_cplx_t x);
    return '{re: x.re, im: {~x.im[63], x.im[62:0]}};
  endfunction

endpackage
