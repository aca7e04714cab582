// Fitter types

package apv_fit_pkg;

  // Cap and logarithm stage
  typedef enum logic [1:0] {
    FRONT_IDLE,
    FRONT_LOG,
    FRONT_JOB
  } front_state_e;

  // Divider and position stage
  typedef enum logic [1:0] {
    BACK_IDLE,
    BACK_DIV_X,
    BACK_DIV_Y,
    BACK_POS
  } back_state_e;

endpackage
