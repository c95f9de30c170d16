// Register block to datapath: shadow and pending configuration, status, events and windows
interface scv_reg_if;
  import scv_pkg::*;

  // Register block to datapath
  scv_cfg_t shadow;
  scv_cfg_t committed;
  logic commit;
  logic hist_pol;
  logic hist_clear;
  logic jones_capture;

  // Datapath to register block
  scv_cfg_t active;
  logic commit_pending;
  scv_status_t status;
  logic [IRQ_W-1:0] event_pulse;
  logic datapath_ready;

  // Datapath window (histograms and logs), one access at a time
  logic window_req;
  logic window_write;
  logic [12:0] window_addr;
  logic [31:0] window_wdata;
  logic window_ack;
  logic window_err;
  logic [31:0] window_rdata;
  // Pulses with the pready that ends an answered access. A log read takes its entry only then.
  logic window_done;

  modport regs(
      output shadow,
      output committed,
      output commit,
      output hist_pol,
      output hist_clear,
      output jones_capture,
      input active,
      input commit_pending,
      input status,
      input event_pulse,
      input datapath_ready,
      output window_req,
      output window_write,
      output window_addr,
      output window_wdata,
      input window_ack,
      input window_err,
      input window_rdata,
      output window_done
  );
  modport supervisor(
      input shadow,
      input committed,
      input commit,
      output active,
      output commit_pending
  );
  modport datapath(
      input hist_pol,
      input hist_clear,
      input jones_capture,
      output status,
      output event_pulse,
      output datapath_ready,
      input window_req,
      input window_write,
      input window_addr,
      input window_wdata,
      output window_ack,
      output window_err,
      output window_rdata,
      input window_done
  );
endinterface
