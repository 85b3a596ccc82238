// Testbench types and model imports of bg_ecd
package tb_ecd_pkg;

  import bg_pkg::*;

  import "DPI-C" function void ecd_m_reset();
  import "DPI-C" function void ecd_m_cfg(
    input int slot,
    input int word,
    input int data
  );
  import "DPI-C" function int ecd_m_group(
    input int slot,
    input int seq,
    input int parity,
    input int start,
    input int coast,
    input int measured,
    input int blanked,
    input int lost,
    input int cancelled,
    input int late,
    input int lock,
    input int snr,
    input longint g_n,
    input int g_frac,
    input int sec,
    input int ns,
    input int phase_err,
    input longint phase_step,
    input int carrier_phase,
    input int sub,
    input int re[16],
    input int im[16],
    input int w0[16],
    input int w1[16],
    input int pd0,
    input int pd1,
    input int gd0,
    input int gd1,
    input int notch_en,
    input int adaptive,
    input int fallback,
    input int sig_switch,
    input int switch_phase,
    input int e_en,
    input int div,
    input longint inc,
    output bit [255:0] rec
  );
  import "DPI-C" function int ecd_m_filtered(input int slot);
  import "DPI-C" function int ecd_m_last_shift();
  import "DPI-C" function int ecd_m_last_tau12();
  import "DPI-C" function int ecd_m_last_counts();
  import "DPI-C" function int ecd_m_snr_waits();
  import "DPI-C" function void ecd_g_weights(
    input int first,
    input int last,
    output int w0[16],
    output int w1[16]
  );
  import "DPI-C" function void ecd_g_seed(input int seed);
  import "DPI-C" function real ecd_g_uniform();
  import "DPI-C" function void ecd_g_points(
    input real amp,
    input real tau,
    input real theta,
    input real sub,
    input real noise,
    output int re[16],
    output int im[16]
  );

  typedef struct {
    bg_grp_hdr_t   hdr;
    int            re[16];
    int            im[16];
    int            w0[16];
    int            w1[16];
    bg_notch_dly_t notch;
    int            div;
    longint        inc;
  } item_t;

endpackage
