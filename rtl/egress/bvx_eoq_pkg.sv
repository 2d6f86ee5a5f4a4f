// Egress queue constants

package bvx_eoq_pkg;

  // Read latencies seen on the queue read interface
  localparam int unsigned BANK_READ_LATENCY = 2;
  localparam int unsigned NEXT_READ_LATENCY = 1;

  // Per-cell reference count, enough for every local port
  localparam int unsigned REFCOUNT_W = 4;

endpackage
