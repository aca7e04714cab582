// Sensor ingest types

package apv_ingest_pkg;

  // Framing state of the sensor stream
  typedef enum logic [1:0] {
    INGEST_IDLE   = 2'd0,
    INGEST_OPEN   = 2'd1,
    INGEST_IGNORE = 2'd2
  } ingest_state_e;

  // Pending input error events, at most two per beat
  localparam int unsigned ERROR_PEND_W = 2;

endpackage
