// Icarus cannot read ppl_pkg, so the port structs are repeated here with the same field order
// and widths. The vector generator compares every field with ppl_pkg before the run.
package ppl_gls_pkg;

  localparam int unsigned AddrWidth = 40;
  localparam int unsigned DataWidth = 128;
  localparam int unsigned StrobeWidth = DataWidth / 8;
  localparam int unsigned IdWidth = 4;
  localparam int unsigned LiteAddrWidth = 12;
  localparam int unsigned LiteDataWidth = 32;

  // AXI4 master
  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrobeWidth-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [DataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  // AXI4-Lite slave
  typedef struct packed {
    logic [LiteAddrWidth-1:0] addr;
    logic [2:0] prot;
  } lite_ax_t;

  typedef struct packed {
    logic [LiteDataWidth-1:0]   data;
    logic [LiteDataWidth/8-1:0] strb;
  } lite_w_t;

  typedef struct packed {
    logic [LiteDataWidth-1:0] data;
    logic [1:0] resp;
  } lite_r_t;

  typedef struct packed {
    lite_ax_t aw;
    logic aw_valid;
    lite_w_t w;
    logic w_valid;
    logic b_ready;
    lite_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } lite_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    lite_r_t r;
    logic r_valid;
  } lite_rsp_t;

endpackage
