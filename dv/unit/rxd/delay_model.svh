// Delay arithmetic model

// Every model value is a 64-bit longint, so no intermediate result is
// truncated, and narrower port fields are widened as they come.
/* verilator lint_off WIDTHEXPAND */

// Round half up by k bits, (v + 2^(k-1)) >> k with an arithmetic shift
function automatic longint model_round(longint value, int bits);
  return (value + (longint'(1) <<< (bits - 1))) >>> bits;
endfunction

// Clamp to the signed range of a width
function automatic longint model_sat(longint value, int bits);
  longint top;
  longint bottom;
  top = (longint'(1) <<< (bits - 1)) - 1;
  bottom = -(longint'(1) <<< (bits - 1));
  if (value > top) return top;
  if (value < bottom) return bottom;
  return value;
endfunction

// Floor of the square root
function automatic longint model_isqrt(longint value);
  longint root;
  if (value <= 0) return 0;
  root = longint'($sqrt(real'(value)));
  while (root * root > value) root--;
  while ((root + 1) * (root + 1) <= value) root++;
  return root;
endfunction

// Sign-extend a field
function automatic longint model_signed(longint value, int bits);
  longint field;
  field = value & ((longint'(1) <<< bits) - 1);
  if (field >= (longint'(1) <<< (bits - 1))) field -= longint'(1) <<< bits;
  return field;
endfunction

// Transmit delay and steering terms of one focal point
// tx saturates to 18 bits, kt and kp to 16 bits, the widths of the port.
function automatic void model_transmit(
    input longint ox, input longint oy, input longint oz, input longint st, input longint sin_t,
    input longint cos_t, input longint sin_p, input longint cos_p, input longint r,
    input longint pitch, output longint tx, output longint kt, output longint kp);
  longint ux;
  longint uy;
  longint uz;
  longint ou;
  longint d2;
  ux = sin_t;
  uy = model_round(cos_t * sin_p, 14);
  uz = model_round(cos_t * cos_p, 14);
  ou = model_round(ox * ux + oy * uy + oz * uz, 14);
  d2 = r * r - 2 * r * ou + (ox * ox + oy * oy + oz * oz);
  tx = model_sat(model_isqrt(d2 < 0 ? 0 : d2) - st, 18);
  kt = model_sat(model_round(pitch * sin_t, 15), 16);
  kp = model_sat(model_round(pitch * uy, 15), 16);
endfunction

// Window index of one element, with its out-of-window flag
function automatic void model_receive(
    input longint tx, input longint lo, input longint kt, input longint kp, input longint ref_value,
    input int col, input int row, input int cols, input int rows, input longint span,
    input longint samples, output longint index, output bit outwin);
  longint cx;
  longint cy;
  longint a;
  longint b;
  longint rel;
  cx = 2 * col - (cols - 1);
  cy = 2 * row - (rows - 1);
  a = tx - 16 * lo - model_round(cx * kt, 8);
  b = -model_round(cy * kp, 8);
  rel = (ref_value + a + b + 8) >>> 4;
  index = lo + rel;
  outwin = rel < 0 || rel >= span || index >= samples;
endfunction

// Aperture test of one quadrant position
function automatic bit model_inside(input longint r, input longint fnum, input longint pitch,
                                    input int qi, input int qj, input int rows);
  longint g;
  longint w;
  longint m;
  longint cyq;
  if (fnum == 0) return 1'b1;
  g   = ((longint'(1) <<< 20) + fnum) / (2 * fnum);
  w   = (r * g + (longint'(1) <<< 15)) >>> 16;
  cyq = (rows > 1) ? 2 * qj + 1 : 0;
  m   = (2 * qi + 1) * (2 * qi + 1) + cyq * cyq;
  return m * pitch * pitch <= w * w * (longint'(1) <<< 18);
endfunction

// Quadrant position of an element
function automatic void model_quadrant(input int col, input int row, input int cols, input int rows,
                                       output int qi, output int qj);
  qi = (col >= cols / 2) ? col - cols / 2 : cols / 2 - 1 - col;
  if (rows == 1) qj = 0;
  else qj = (row >= rows / 2) ? row - rows / 2 : rows / 2 - 1 - row;
endfunction
