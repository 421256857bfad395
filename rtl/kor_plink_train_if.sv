// Training control and results between the deskew and the link controller

interface kor_plink_train_if;

  import kor_plink_pkg::*;

  // Controller to deskew. run low holds the receiver idle and untrained, start is a one-cycle
  // pulse that drops flit mode and begins a new training attempt. epoch is our training epoch,
  // which a partner countdown must echo to arm the flit start.
  logic                       run;
  logic                       start;
  logic         [        1:0] epoch;

  // Training result. done pulses at the end of every attempt, with pass and lane_fail valid in
  // that cycle. lane_fail and reversed hold until the next done.
  logic                       done;
  logic                       pass;
  logic                       trained;
  logic                       reversed;
  logic         [PlLanes-1:0] lane_fail;

  // The partner's training sets, one pulse per set seen whole and consistent on all four lanes
  logic                       partner_valid;
  pl_ts_state_e               partner_state;
  logic                       partner_cold;
  logic         [        1:0] partner_epoch;
  logic         [        1:0] partner_echo;

  // Receive flit mode and the receive-side reasons to leave it
  logic                       flit_mode;
  logic                       lock_lost;
  logic                       sets_in_flit;

  modport deskew(
      input run,
      input start,
      input epoch,
      output done,
      output pass,
      output trained,
      output reversed,
      output lane_fail,
      output partner_valid,
      output partner_state,
      output partner_cold,
      output partner_epoch,
      output partner_echo,
      output flit_mode,
      output lock_lost,
      output sets_in_flit
  );

  modport ctrl(
      output run,
      output start,
      output epoch,
      input done,
      input pass,
      input trained,
      input reversed,
      input lane_fail,
      input partner_valid,
      input partner_state,
      input partner_cold,
      input partner_epoch,
      input partner_echo,
      input flit_mode,
      input lock_lost,
      input sets_in_flit
  );

endinterface
