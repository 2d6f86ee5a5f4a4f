// Registers, statistics and interrupts

module bvx_reg
  import bvx_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic [APB_ADDR_W-1:0]        paddr,
  input  logic                         psel,
  input  logic                         penable,
  input  logic                         pwrite,
  input  logic [APB_DATA_W-1:0]        pwdata,
  input  logic [APB_DATA_W/8-1:0]      pstrb,
  output logic [APB_DATA_W-1:0]        prdata,
  output logic                         pready,
  output logic                         pslverr,
  output logic                         irq,
  output config_t                      cfg,
  input  logic                         ibm_init_done,
  input  logic                         eoq_init_done,
  bvx_table_if.owner                   port_map,
  input  hrx_events_t                  hrx_events,
  input  ibm_events_t                  ibm_events,
  input  vca_events_t                  vca_events,
  input  dsp_events_t                  dsp_events,
  input  lnk_events_t [NUM_LINKS-1:0]  lnk_events,
  input  logic                         merge_dropped,
  input  hlt_events_t                  hlt_events,
  input  ero_events_t                  ero_events,
  input  eoq_events_t                  eoq_events,
  input  ecs_events_t                  ecs_events,
  input  eps_events_t                  eps_events
);

  assign prdata = '0;
  assign pready = 1'b1;
  assign pslverr = 1'b1;
  assign irq = 1'b0;
  assign cfg = '0;
  assign port_map.data = '0;

endmodule
