// Fabric link layer

module bvx_lnk
  import bvx_pkg::*;
// The link number is given by the top level and is not needed inside
/* verilator lint_off UNUSEDPARAM */
#(
  parameter int unsigned LINK_INDEX = 0
)
/* verilator lint_on UNUSEDPARAM */
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  config_t                             cfg,
  output logic                   [LINK_W-1:0] pcs_tx_data,
  output logic                                pcs_tx_valid,
  input  logic                                pcs_tx_ready,
  input  logic                   [LINK_W-1:0] pcs_rx_data,
  input  logic                                pcs_rx_valid,
  input  logic                                pcs_block_lock,
  input  logic                                pause_send,
  input  logic                   [NUM_CLASSES-1:0] pause_classes,
  output logic                   [NUM_CLASSES-1:0] pause_received,
         bvx_link_tx_if.link                  tx,
         bvx_link_rx_if.link                  rx,
         bvx_msg_if.source                    msg_out,
         bvx_msg_if.sink                      restart,
  input  logic [NUM_ADAPTERS-1:0][RESTART_W-1:0] peer_number,
  input  logic                   [NUM_ADAPTERS-1:0] peer_recorded,
         bvx_link_health_if.link              health,
  output lnk_events_t                         events
);

  // Transmit buffer of four cells covers the sprayer's reaction to cell_ready
  localparam int unsigned TX_CELLS = 4;

  // Receive buffer in cells. After xoff rises, up to 43 beats can pass before the header that
  // carries it has left (the cell in progress, the cell carrying it and the output pipeline), and
  // the plane stops within 64 beats more. At three beats per smallest data cell that is at most
  // 37 cells, so program an XOFF level of at least 40 free cells (XON 48) with this size.
  localparam int unsigned RX_CELLS = 64;

  localparam int unsigned MESSAGE_COUNT_W = $clog2(MAX_CTL_MESSAGES + 1);

  logic                           control_valid;
  logic     [      ADAPTER_W-1:0] control_peer;
  logic     [MESSAGE_COUNT_W-1:0] control_count;
  logic                           control_pop;
  logic                           control_discard;
  logic                           control_empty;
  logic                           message_read;
  message_t                       message_data;
  logic                           local_xoff;
  logic                           peer_xoff;
  logic                           cell_out;
  logic                           cell_flushed;
  logic                           cell_overflow;
  logic                           cell_good;
  logic                           cell_misrouted;
  logic                           message_dropped;
  logic                           hec_error;
  logic                           crc_error;
  logic                           epoch_cell;
  logic                           epoch_message;
  logic                           pack_ready;
  peer_message_t                  pack_message;
  logic           [RESTART_W-1:0] pack_epoch;
  logic           [RESTART_W-1:0] control_epoch;

  // Control message packing
  bvx_lnk_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .run(cfg.run),
      .pack_wait(cfg.lnk_pack_wait),
      .msg_valid(restart.valid || tx.msg_valid),
      .msg_ready(pack_ready),
      .message(pack_message),
      .message_epoch(pack_epoch),
      .cell_valid(control_valid),
      .cell_peer(control_peer),
      .cell_count(control_count),
      .cell_epoch(control_epoch),
      .cell_pop(control_pop),
      .cell_discard(control_discard),
      .message_read(message_read),
      .message_data(message_data),
      .empty(control_empty)
  );

  // Restart messages go ahead of the sprayer's messages, and each message takes the epoch of its
  // peer as it enters, like a data cell
  assign restart.ready = pack_ready;
  assign tx.msg_ready  = pack_ready && !restart.valid;
  assign pack_message  = restart.valid ? restart.message : tx.message;
  assign pack_epoch    = (cfg.restart_enable && peer_recorded[pack_message.peer])
                         ? peer_number[pack_message.peer] : '0;

  // Transmit side
  bvx_lnk_tx #(
      .TX_CELLS(TX_CELLS)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .flush(health.flush),
      .in_service(health.up),
      .pause_send(pause_send),
      .pause_classes(pause_classes),
      .local_xoff(local_xoff),
      .peer_xoff(peer_xoff),
      .cell_valid(tx.cell_valid),
      .cell_ready(tx.cell_ready),
      .cell_header(tx.header),
      .cell_data(tx.data),
      .peer_number(peer_number),
      .peer_recorded(peer_recorded),
      .control_valid(control_valid),
      .control_peer(control_peer),
      .control_count(control_count),
      .control_epoch(control_epoch),
      .control_pop(control_pop),
      .control_discard(control_discard),
      .message_read(message_read),
      .message_data(message_data),
      .control_empty(control_empty),
      .pcs_tx_data(pcs_tx_data),
      .pcs_tx_valid(pcs_tx_valid),
      .pcs_tx_ready(pcs_tx_ready),
      .tx_empty(health.tx_empty),
      .cell_out(cell_out),
      .cell_flushed(cell_flushed)
  );

  // Receive side
  bvx_lnk_rx #(
      .RX_CELLS(RX_CELLS)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .pcs_rx_data(pcs_rx_data),
      .pcs_rx_valid(pcs_rx_valid),
      .pcs_block_lock(pcs_block_lock),
      .peer_number(peer_number),
      .peer_recorded(peer_recorded),
      .cell_valid(rx.cell_valid),
      .cell_ready(rx.cell_ready),
      .cell_header(rx.header),
      .cell_data(rx.data),
      .msg_valid(msg_out.valid),
      .msg_ready(msg_out.ready),
      .msg(msg_out.message),
      .reach_valid(health.reach_valid),
      .reach_plane(health.reach_plane),
      .reach_adapters(health.reach_adapters),
      .hec_error(hec_error),
      .crc_error(crc_error),
      .cell_good(cell_good),
      .cell_overflow(cell_overflow),
      .cell_misrouted(cell_misrouted),
      .message_dropped(message_dropped),
      .epoch_cell(epoch_cell),
      .epoch_message(epoch_message),
      .pause_classes(pause_received),
      .peer_xoff(peer_xoff),
      .local_xoff(local_xoff)
  );

  // Health reports
  assign health.block_lock = pcs_block_lock;
  assign health.hec_error  = hec_error;
  assign health.crc_error  = crc_error;
  assign health.cell_good  = cell_good;
  assign health.peer_xoff  = peer_xoff;
  assign health.local_xoff = local_xoff;

  // Events
  always_comb begin
    events                 = '0;
    events.cell_out        = cell_out;
    events.cell_in         = cell_good;
    events.hec_error       = hec_error;
    events.crc_error       = crc_error;
    events.cell_misrouted  = cell_misrouted;
    events.message_dropped = message_dropped;
    events.cell_flushed    = cell_flushed;
    events.cell_overflow   = cell_overflow;
    events.epoch_cell      = epoch_cell;
    events.epoch_message   = epoch_message;
  end

endmodule
