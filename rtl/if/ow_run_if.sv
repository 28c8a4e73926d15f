// ============================================================================
// ow_run_if.sv : run control among sequencer, issue, compare, map and share
// ============================================================================

interface ow_run_if;
  import ow_pkg::*;

  // From the sequencer
  logic   run_start;        // pulse, a run begins, failure map clears
  logic   run_active;       // BIST owns its share of the channel
  logic   halt;             // abort or stop, no new picks, unissued ops dropped
  logic   engine_idle;      // sequencer, address map and issue hold no step or op
  logic   [WINDOWS-1:0] windows_busy;  // windows whose ops may remain in the engine

  // From issue, compare and failure map
  logic   addr_idle;        // no step in the address map stages
  logic   issue_idle;       // no context, write data or tracker entry in use
  logic   cmp_busy;
  logic   fmap_busy;

  // From share
  logic   mission_drained;  // offline and no mission transaction outstanding
  logic   fatal;            // pulse, stray response or BIST request refused
  error_e fatal_code;
  logic   drain_busy;       // a window drain is in progress

  modport seq(
      output run_start, output run_active, output halt, output engine_idle,
      output windows_busy,
      input addr_idle, input issue_idle, input cmp_busy, input fmap_busy,
      input mission_drained, input fatal, input fatal_code, input drain_busy
  );

  modport addr(output addr_idle);

  modport issue(input run_start, input run_active, input halt, output issue_idle);
  modport cmp(input run_start, output cmp_busy);
  modport fmap(input run_start, output fmap_busy);

  modport share(
      input run_start, input run_active, input engine_idle, input windows_busy,
      output mission_drained, output fatal, output fatal_code, output drain_busy
  );
endinterface
