// Types private to bg_host: the internal register bus between the slave and the register blocks
package bg_host_pkg;

  localparam int unsigned RegAddrW = 16;
  localparam int unsigned RegDataW = 32;
  localparam int unsigned RegStrbW = RegDataW / 8;

  // Word index within a slot's status or weight block
  localparam int unsigned StatWordW = 3;

  localparam int unsigned StartLeadW = 24;

  // Ring writer's AXI4 master
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiStrbW = AxiDataW / 8;

  // Register block that serves an access
  typedef enum logic [2:0] {
    TGT_NONE = 3'd0,
    TGT_REGS = 3'd1,
    TGT_IRQ  = 3'd2,
    TGT_RING = 3'd3,
    TGT_SLOT = 3'd4,
    TGT_ACQ  = 3'd5,
    TGT_NULL = 3'd6
  } bg_host_tgt_e;

  typedef struct packed {
    bg_host_tgt_e        tgt;
    logic                write;
    logic [RegAddrW-1:0] addr;
    logic [RegDataW-1:0] wdata;
  } bg_host_req_t;

  typedef struct packed {
    logic                err;
    logic [RegDataW-1:0] rdata;
  } bg_host_rsp_t;

endpackage
