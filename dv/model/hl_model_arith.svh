// RANGE GUARD
// Every intermediate of the model must stay within 63 bits. A product is
// refused above 60 bits so that a sum of four of them still fits.
int unsigned range_errors = 0;

function automatic void range_error(string what);
  range_errors++;
  if (range_errors <= 20) $display("ERROR hl_model: %s out of range", what);
endfunction

function automatic int bit_length(longint x);
  longint m = (x < 0) ? -x : x;
  int n = 0;
  if (m < 0) return 64;
  if (m == 0) return 0;
  for (int step = 32; step > 0; step = step / 2)
    if ((m >> (n + step)) != 0) n += step;
  return n + 1;
endfunction

function automatic longint mul(longint a, longint b);
  if (bit_length(a) + bit_length(b) > 60) range_error("product");
  return a * b;
endfunction

function automatic longint fit(longint x, int width = 63);
  if (bit_length(x) > width - 1) range_error($sformatf("value %0d in %0d bits", x, width));
  return x;
endfunction

function automatic longint pow2(int s);
  return longint'(1) <<< s;
endfunction

// NOTATION OPERATORS
function automatic longint rnd(longint x, int s);
  return fit(x + pow2(s - 1)) >>> s;
endfunction

function automatic longint sat(longint x, int w);
  longint lim = pow2(w - 1) - 1;
  if (x > lim) return lim;
  if (x < -lim) return -lim;
  return x;
endfunction

function automatic longint sat_flag(longint x, int w, inout bit hit);
  longint y = sat(x, w);
  if (y != x) hit = 1'b1;
  return y;
endfunction

function automatic longint usat(longint x, int w);
  longint lim = pow2(w) - 1;
  if (x > lim) return lim;
  if (x < 0) return 0;
  return x;
endfunction

function automatic longint rcp(int p, longint x, int w);
  longint top = pow2(w) - 1;
  longint q;
  if (x < 0) range_error("negative rcp operand");
  if (x <= 0) return top;
  q = pow2(p) / x;
  return (q > top) ? top : q;
endfunction

function automatic longint isqrt(longint n);
  longint r = 0;
  if (n < 0) begin
    range_error("negative isqrt operand");
    return 0;
  end
  for (int b = 30; b >= 0; b--) begin
    longint t = r | pow2(b);
    if (t * t <= n) r = t;
  end
  return r;
endfunction

function automatic longint min64(longint a, longint b);
  return (a < b) ? a : b;
endfunction

function automatic longint max64(longint a, longint b);
  return (a > b) ? a : b;
endfunction

// CORDIC
localparam int     CORDIC_ITER = `HL_QR_ITER;
localparam longint CORDIC_GAIN = 10188014;
localparam int     WORK_W      = `HL_QR_W;

function automatic longint work(longint v);
  return fit(v, WORK_W);
endfunction

function automatic longint gain_comp(longint v);
  return work(rnd(mul(v, CORDIC_GAIN), `HL_QR_GAIN_SHIFT));
endfunction

function automatic void cordic_vector(inout longint x, inout longint y, output bit flip,
                                      output bit [CORDIC_ITER-1:0] dirs);
  longint xs, ys;
  flip = 1'b0;
  if (x < 0) begin
    x = -x;
    y = -y;
    flip = 1'b1;
  end
  for (int i = 0; i < CORDIC_ITER; i++) begin
    dirs[i] = (y < 0);
    xs = x >>> i;
    ys = y >>> i;
    if (!dirs[i]) begin
      x = work(x + ys);
      y = work(y - xs);
    end else begin
      x = work(x - ys);
      y = work(y + xs);
    end
  end
  x = gain_comp(x);
  y = 0;
endfunction

function automatic void cordic_rotate(inout longint u, inout longint v, input bit flip,
                                      input bit [CORDIC_ITER-1:0] dirs);
  longint us, vs;
  if (flip) begin
    u = -u;
    v = -v;
  end
  for (int i = 0; i < CORDIC_ITER; i++) begin
    us = u >>> i;
    vs = v >>> i;
    if (!dirs[i]) begin
      u = work(u + vs);
      v = work(v - us);
    end else begin
      u = work(u - vs);
      v = work(v + us);
    end
  end
  u = gain_comp(u);
  v = gain_comp(v);
endfunction
