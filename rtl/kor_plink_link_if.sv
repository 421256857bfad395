// Link state from the link controller to the link layer, and the events that end flit mode

interface kor_plink_link_if;

  import kor_plink_pkg::*;

  // Controller outputs. tx_tick is high one cycle in four while the TX is in flit mode, and a
  // flit starts at every tick. rx_flit_mode is high while received beats are flit beats.
  // link_ready is high while both directions are in flit mode. flush is a one-cycle pulse at a
  // cold restart, retrain a one-cycle pulse at the start of a warm retrain.
  logic tx_tick;
  logic rx_flit_mode;
  logic link_ready;
  logic flush;
  logic retrain;

  // Verdict of every flit received in flit mode, from the flit receiver
  logic rx_flit_done;
  logic rx_accepted;

  // Protocol errors, each starting a cold restart
  logic tx_protocol_error;
  logic rx_protocol_error;
  logic place_protocol_error;
  logic credit_protocol_error;

  modport ctrl(
      output tx_tick,
      output rx_flit_mode,
      output link_ready,
      output flush,
      output retrain,
      input rx_flit_done,
      input rx_accepted,
      input tx_protocol_error,
      input rx_protocol_error,
      input place_protocol_error,
      input credit_protocol_error
  );

  modport retry_tx(
      input tx_tick,
      input link_ready,
      input flush,
      input retrain,
      output tx_protocol_error
  );

  modport retry_rx(
      input rx_flit_mode,
      input link_ready,
      input flush,
      input retrain,
      output rx_protocol_error
  );

  modport flit_tx(input tx_tick, input flush);

  modport flit_rx(input rx_flit_mode, input flush, output rx_flit_done, output rx_accepted);

  modport fec(input rx_flit_mode, input flush);

  modport rxbuf(input link_ready, input flush, output place_protocol_error);

endinterface
