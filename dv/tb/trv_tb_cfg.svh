// ============================================================================
// trv_tb_cfg.svh : testbench constants, patterns and error log
// ============================================================================

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
localparam int PORTS        = 4;
localparam int MASTERS      = 2;
localparam int CLASS_P      = 0;
localparam int CLASS_NP     = 1;
localparam int CLASS_CPL    = 2;

// Credit classes in rxfc order
localparam int FC_PH        = 0;
localparam int FC_PD        = 1;
localparam int FC_NPH       = 2;
localparam int FC_NPD       = 3;
localparam int ADVERTISED[4] = '{32, 272, 32, 64};

// ----------------------------------------------------------------------------
// Address plan of the tests (matches gen_golden.py)
// ----------------------------------------------------------------------------
localparam bit [19:0] ECAM_BASE_REG = 20'h0000E;
localparam bit [47:0] ECAM_ADDR     = 48'h0000_E000_0000;
localparam bit [63:0] DMA_BASE      = 64'h0000_0001_0000_0000;
localparam bit [63:0] DMA_BASE_32   = 64'h0000_0000_1000_0000;
localparam bit [63:0] MSI_ADDR      = 64'h0000_0000_FEE0_0000;
localparam bit [63:0] MSI_BASE_REG  = 64'h0000_0000_000F_EE00;
localparam bit [63:0] MSI_LIMIT_REG = 64'h0000_0000_000F_EE0F;

function automatic bit [7:0] sec_bus(int port);
  return 8'(8'h10 * (port + 1));
endfunction

function automatic bit [7:0] sub_bus(int port);
  return 8'(sec_bus(port) + 8'h0F);
endfunction

function automatic bit [15:0] port_rid(int port);
  return {8'h00, 5'(port), 3'd0};
endfunction

function automatic bit [15:0] device_rid(int port, int func = 0);
  return {sec_bus(port), 5'd0, 3'(func)};
endfunction

function automatic bit [11:0] mem_base_mb(int port);
  return 12'(12'h800 + 12'h40 * port);
endfunction

function automatic bit [43:0] pref_base_mb(int port);
  return 44'(44'h40000 + 44'h1000 * port);
endfunction

function automatic bit [63:0] mem_window(int port);
  return 64'(mem_base_mb(port)) << 20;
endfunction

function automatic bit [63:0] pref_window(int port);
  return 64'(pref_base_mb(port)) << 20;
endfunction

// ----------------------------------------------------------------------------
// Data patterns
// ----------------------------------------------------------------------------
function automatic bit [7:0] pattern_byte(int seed, int index);
  return 8'(seed + 7 * index + (index >> 8));
endfunction

function automatic bit [7:0] mem_init_byte(bit [63:0] addr);
  bit [63:0] value;
  value = addr ^ (addr >> 8) ^ (addr >> 16) ^ (addr >> 24) ^ (addr >> 32) ^ 64'h5A;
  return value[7:0];
endfunction

function automatic int rand_range(int low, int high);
  if (high <= low) return low;
  return low + int'($urandom % (high - low + 1));
endfunction

function automatic bit chance(int percent);
  return int'($urandom % 100) < percent;
endfunction

// ----------------------------------------------------------------------------
// Cycle count and error log
// ----------------------------------------------------------------------------
longint cycle;
bit     trace;
int     error_count;
int     check_count;
string  first_error;

function automatic void tb_error(string message);
  if (error_count == 0) first_error = message;
  error_count++;
  if (error_count <= 30) $display("ERROR [%0d] %s", cycle, message);
endfunction

function automatic void tb_check(bit condition, string message);
  check_count++;
  if (!condition) tb_error(message);
endfunction

function automatic void figure(string name, real value, string unit, string target);
  $display("FIGURE %-34s %10.2f %-14s %s", name, value, unit, target);
endfunction

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------
localparam int REG_BLOCK_ID           = 'h0000;
localparam int REG_VERSION            = 'h0004;
localparam int REG_ECAM_BASE          = 'h0010;
localparam int REG_COMMIT             = 'h0014;
localparam int REG_IRQ_STATUS         = 'h0020;

localparam int REG_BUS                = 'h000;
localparam int REG_MEM_BASE           = 'h004;
localparam int REG_MEM_LIMIT          = 'h008;
localparam int REG_PREF_BASE_LO       = 'h00C;
localparam int REG_PREF_BASE_HI       = 'h010;
localparam int REG_PREF_LIMIT_LO      = 'h014;
localparam int REG_PREF_LIMIT_HI      = 'h018;
localparam int REG_MSI_BASE_LO        = 'h01C;
localparam int REG_MSI_BASE_HI        = 'h020;
localparam int REG_MSI_LIMIT_LO       = 'h024;
localparam int REG_MSI_LIMIT_HI       = 'h028;
localparam int REG_COMPLETION_TIMEOUT = 'h02C;
localparam int REG_STALL_TIMEOUT      = 'h030;
localparam int REG_PORT_CTRL          = 'h034;
localparam int REG_TRIG_EN            = 'h038;
localparam int REG_ACTIVE             = 'h100;

localparam int REG_LINK_CTRL          = 'h200;
localparam int REG_LINK_STATUS        = 'h204;
localparam int REG_ERR_STATUS         = 'h208;
localparam int REG_ERR_INT_EN         = 'h20C;
localparam int REG_ERR_HDR0           = 'h210;
localparam int REG_ERR_SRC_ID         = 'h220;
localparam int REG_CNT_UNEXP_CPL      = 'h224;
localparam int REG_CNT_MSG_OTHER      = 'h228;
localparam int REG_CNT_MALFORMED      = 'h22C;
localparam int REG_INTX_STATUS        = 'h230;
localparam int REG_INTX_INT_EN        = 'h234;

localparam int CONFIG_REGS[15] = '{'h000, 'h004, 'h008, 'h00C, 'h010, 'h014, 'h018, 'h01C, 'h020,
                                   'h024, 'h028, 'h02C, 'h030, 'h034, 'h038};
localparam int HEADER_DWS             = 29;

function automatic int port_reg(int port, int offset);
  return 'h1000 + 'h400 * port + offset;
endfunction
