// Memory and core data model

localparam int DIR_NONE = 0;
localparam int DIR_SHARED = 1;
localparam int DIR_OWNER = 2;

// Architectural data: committed values and per-hart transactional overlay
logic [63:0] arch[logic [40:0]];
logic [63:0] ovl_data[NH][logic [40:0]];
logic [7:0]  ovl_mask[NH][logic [40:0]];
bit          touched[logic [37:0]];
longint      line_store_cycle[logic [37:0]];

function automatic logic [63:0] init_dw(logic [40:0] dw);
  return {dw[15:0] ^ 16'hA5C3, 7'h5b, dw};
endfunction

function automatic logic [63:0] merge_bytes(logic [63:0] old, logic [63:0] data, logic [7:0] be);
  logic [63:0] r = old;
  for (int b = 0; b < 8; b++) if (be[b]) r[8*b+:8] = data[8*b+:8];
  return r;
endfunction

function automatic logic [63:0] mask_bytes(logic [63:0] data, logic [7:0] be);
  return merge_bytes(64'h0, data, be);
endfunction

function automatic logic [63:0] arch_get(logic [40:0] dw);
  if (arch.exists(dw)) return arch[dw];
  return init_dw(dw);
endfunction

function automatic logic [63:0] view_get(int h, logic [40:0] dw);
  logic [63:0] v = arch_get(dw);
  if (ovl_mask[h].exists(dw)) v = merge_bytes(v, ovl_data[h][dw], ovl_mask[h][dw]);
  return v;
endfunction

// Memory and directory
logic [511:0] mem[logic [37:0]];
int           dir[logic [37:0]];

function automatic logic [511:0] init_line(logic [37:0] line);
  logic [511:0] v;
  for (int d = 0; d < 8; d++) v[64*d+:64] = init_dw({line, d[2:0]});
  return v;
endfunction

function automatic logic [511:0] mem_get(logic [37:0] line);
  if (mem.exists(line)) return mem[line];
  return init_line(line);
endfunction

function automatic logic [63:0] mem_dw(logic [40:0] dw);
  logic [511:0] v = mem_get(dw[40:3]);
  return v[64*dw[2:0]+:64];
endfunction

// Committed line as the core model sees it
function automatic logic [511:0] arch_line(logic [37:0] line);
  logic [511:0] v;
  for (int d = 0; d < 8; d++) v[64*d+:64] = arch_get({line, d[2:0]});
  return v;
endfunction

function automatic int dir_get(logic [37:0] line);
  if (dir.exists(line)) return dir[line];
  return DIR_NONE;
endfunction

// Simulate another cache writing a line the cache no longer holds
function automatic void remote_write(logic [40:0] dw, logic [63:0] data);
  logic [511:0] v = mem_get(dw[40:3]);
  v[64*dw[2:0]+:64] = data;
  mem[dw[40:3]] = v;
  arch[dw] = data;
endfunction

