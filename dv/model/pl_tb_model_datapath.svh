// Generator, phase shifter, compactor and MISR steps

// One ring generator step without injection
function automatic bit [63:0] pl_tb_ring_step(bit [63:0] state);
  bit [63:0] next;
  next = {state[62:0], state[63]};
  for (int k = 0; k < RING_FB_NUM; k++) begin
    next[RING_FB_DST[k]] ^= state[RING_FB_SRC[k]];
  end
  return next;
endfunction

// Channel bits onto the injector flops
function automatic bit [63:0] pl_tb_inject(bit [7:0] beat);
  bit [63:0] bits;
  bits = '0;
  for (int i = 0; i < NUM_CHANNELS; i++) begin
    bits[INJECT_POS[i]] = beat[i];
  end
  return bits;
endfunction

// Phase shifter output for all chains
function automatic bit [255:0] pl_tb_slice(bit [63:0] state);
  bit [255:0] slice;
  for (int c = 0; c < NUM_CHAINS; c++) begin
    slice[c] = state[PS_TAPS[c][0]] ^ state[PS_TAPS[c][1]] ^ state[PS_TAPS[c][2]];
  end
  return slice;
endfunction

// Compactor outputs of one strobe, masked chains left out
function automatic bit [15:0] pl_tb_compact(bit [255:0] so, bit [255:0] mask);
  bit [15:0] y;
  y = '0;
  for (int c = 0; c < NUM_CHAINS; c++) begin
    if (so[c] && !mask[c]) y ^= COMPACT_COLS[c];
  end
  return y;
endfunction

function automatic bit [63:0] pl_tb_spread(bit [15:0] y);
  bit [63:0] bits;
  bits = '0;
  for (int o = 0; o < COMPACT_WIDTH; o++) begin
    bits[4*o] = y[o];
  end
  return bits;
endfunction

function automatic bit [63:0] pl_tb_misr_shift(bit [63:0] misr);
  bit [63:0] next;
  next[0] = misr[63];
  for (int i = 1; i < MISR_WIDTH; i++) begin
    next[i] = misr[i-1] ^ (MISR_POLY[i] & misr[63]);
  end
  return next;
endfunction

function automatic bit [63:0] pl_tb_misr_step(bit [63:0] misr, bit [15:0] y);
  return pl_tb_misr_shift(misr) ^ pl_tb_spread(y);
endfunction

// X flags through the same shift: a bit is unknown if any of its inputs is
function automatic bit [63:0] pl_tb_misr_x_step(bit [63:0] misr_x, bit [15:0] y_x);
  bit [63:0] next;
  next[0] = misr_x[63];
  for (int i = 1; i < MISR_WIDTH; i++) begin
    next[i] = misr_x[i-1] | (MISR_POLY[i] & misr_x[63]);
  end
  return next | pl_tb_spread(y_x);
endfunction
