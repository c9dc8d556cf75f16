// Delay tables and geometry

// Table words are built from 64-bit model values.
/* verilator lint_off WIDTHEXPAND */

localparam real SAMPLE_MM = 0.0385;
localparam real PITCH_SAMPLES = 5.71;
localparam real SECTOR_DEG = 36.5;
localparam real PI = 3.14159265358979;

int org_x[64];
int org_y[64];
int org_z[64];
int org_st[64];
int org_lo0[64];
int az_sin[64];
int az_cos[64];
int el_sin[64];
int el_cos[64];

// Draw an integer in [low, high]
function automatic int urange(int low, int high);
  return low + int'($urandom % (high - low + 1));
endfunction

function automatic int q14(real value);
  return int'($floor(value * 16384.0 + 0.5));
endfunction

function automatic int q4(real value);
  return int'($floor(value * 16.0 + 0.5));
endfunction

// Fill the line tables with a sector of +-36.5 degrees in both angles
task automatic make_sector_tables();
  real angle;
  for (int k = 0; k < 64; k++) begin
    angle = (-SECTOR_DEG + 2.0 * SECTOR_DEG * k / 63.0) * PI / 180.0;
    az_sin[k] = q14($sin(angle));
    az_cos[k] = q14($cos(angle));
    el_sin[k] = q14($sin(angle));
    el_cos[k] = q14($cos(angle));
  end
endtask

// Fill the line tables with arbitrary Q1.14 words
task automatic make_random_line_tables();
  for (int k = 0; k < 64; k++) begin
    az_sin[k] = int'(model_signed($urandom, 16));
    az_cos[k] = int'(model_signed($urandom, 16));
    el_sin[k] = int'(model_signed($urandom, 16));
    el_cos[k] = int'(model_signed($urandom, 16));
  end
endtask

// Virtual source at distance behind the array, steered by two angles
// The start offset is the source's distance, so tx is about r on the axis.
task automatic make_origin(int index, real distance, real az_deg, real el_deg, int lo0);
  real theta;
  real phi;
  theta = az_deg * PI / 180.0;
  phi = el_deg * PI / 180.0;
  org_x[index] = q4(-distance * $sin(theta));
  org_y[index] = q4(-distance * $cos(theta) * $sin(phi));
  org_z[index] = q4(-distance * $cos(theta) * $cos(phi));
  org_st[index] = q4(distance);
  org_lo0[index] = lo0;
endtask

// Diverging wave, zone arc and compound steering origins
task automatic make_origin_set();
  make_origin(0, 150.0 + urange(0, 400), 0.0, 0.0, 0);
  for (int k = 1; k < 17; k++) begin
    make_origin(k, 260.0, -27.0 + 18.0 * ((k - 1) % 4), -27.0 + 18.0 * ((k - 1) / 4), 0);
  end
  for (int k = 17; k < 42; k++) begin
    make_origin(k, 2000.0, -20.0 + 10.0 * ((k - 17) % 5), -20.0 + 10.0 * ((k - 17) / 5), 0);
  end
  for (int k = 42; k < 64; k++) begin
    org_x[k]   = int'(model_signed($urandom, 18));
    org_y[k]   = int'(model_signed($urandom, 18));
    org_z[k]   = int'(model_signed($urandom, 18));
    org_st[k]  = int'(model_signed($urandom, 18));
    org_lo0[k] = urange(0, 7000);
  end
endtask

// Load one table word, leaving the port enabled for the next one
// Releasing the enable in the same clock as the next word sets it again
// loses words in Verilator, so load_end releases it once per table.
task automatic load_word(int sel, int addr, int data);
  tbl_ld_en   <= 1'b1;
  tbl_ld_sel  <= 4'(sel);
  tbl_ld_addr <= 18'(addr);
  tbl_ld_data <= 32'(data);
  @(posedge clk);
endtask

task automatic load_end();
  tbl_ld_en <= 1'b0;
  @(posedge clk);
endtask

// Load the origin and line tables
task automatic load_geometry_tables();
  for (int k = 0; k < 64; k++) begin
    load_word(GBF_TBL_ORIGIN, 4 * k, org_x[k] & 32'h3ffff);
    load_word(GBF_TBL_ORIGIN, 4 * k + 1, org_y[k] & 32'h3ffff);
    load_word(GBF_TBL_ORIGIN, 4 * k + 2, org_z[k] & 32'h3ffff);
    load_word(GBF_TBL_ORIGIN, 4 * k + 3, (org_st[k] & 32'h3ffff) | (org_lo0[k] << 18));
  end
  for (int k = 0; k < 64; k++) begin
    load_word(GBF_TBL_AZ, k, (az_cos[k] << 16) | (az_sin[k] & 32'hffff));
    load_word(GBF_TBL_EL, k, (el_cos[k] << 16) | (el_sin[k] & 32'hffff));
  end
  load_end();
endtask
