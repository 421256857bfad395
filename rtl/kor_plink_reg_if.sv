// Configuration from the register block, and the status and events each unit reports

interface kor_plink_reg_if;

  import kor_plink_pkg::*;

  // Configuration
  logic           enable;
  logic           retrain_cmd;
  logic    [15:0] request_timeout;
  logic    [15:0] replay_timeout;
  logic    [15:0] retrain_limit;
  logic    [ 7:0] weight0;
  logic    [ 7:0] weight1;
  logic    [15:0] bucket_rate;
  logic    [15:0] bucket_depth;

  // Retry TX events, one cycle each. flush_dropped is the count of unacknowledged flits dropped
  // by a flush, in the flush cycle.
  logic           tx_data;
  logic           tx_replay;
  logic    [ 1:0] tx_req_queued;
  logic    [ 1:0] tx_req_dropped;
  logic    [ 7:0] tx_flush_dropped;
  logic           tx_ack_error;
  logic           tx_req_error;

  // Retry RX events
  logic           rx_data;
  logic           rx_duplicate;
  logic           rx_req_sent;
  logic           rx_req_timeout;
  logic           rx_replay_timeout;
  logic           rx_seq_error;

  // Flit RX events
  logic           rx_flit;
  logic           rx_crc_reject;
  logic           rx_fec_reject;

  // RX class buffer events
  logic           place_error;

  // Credit error of the class arbiter, assigned at the top
  logic           credit_error;

  // Link controller status and events
  pl_link_state_e state;
  logic           link_up;
  logic           rx_reversed;
  logic           rx_trained;
  logic    [ 3:0] lane_fail;
  logic           ev_link_up;
  logic           ev_link_down;
  logic           ev_retrain;
  logic           ev_cold;
  logic           ev_train_fail;

  modport regs(
      output enable,
      output retrain_cmd,
      output request_timeout,
      output replay_timeout,
      output retrain_limit,
      output weight0,
      output weight1,
      output bucket_rate,
      output bucket_depth,
      input tx_data,
      input tx_replay,
      input tx_req_queued,
      input tx_req_dropped,
      input tx_flush_dropped,
      input tx_ack_error,
      input tx_req_error,
      input rx_data,
      input rx_duplicate,
      input rx_req_sent,
      input rx_req_timeout,
      input rx_replay_timeout,
      input rx_seq_error,
      input rx_flit,
      input rx_crc_reject,
      input rx_fec_reject,
      input place_error,
      input credit_error,
      input state,
      input link_up,
      input rx_reversed,
      input rx_trained,
      input lane_fail,
      input ev_link_up,
      input ev_link_down,
      input ev_retrain,
      input ev_cold,
      input ev_train_fail
  );

  modport classes(input weight0, input weight1, input bucket_rate, input bucket_depth);

  modport retry_tx(
      output tx_data,
      output tx_replay,
      output tx_req_queued,
      output tx_req_dropped,
      output tx_flush_dropped,
      output tx_ack_error,
      output tx_req_error
  );

  modport retry_rx(
      input request_timeout,
      input replay_timeout,
      output rx_data,
      output rx_duplicate,
      output rx_req_sent,
      output rx_req_timeout,
      output rx_replay_timeout,
      output rx_seq_error
  );

  modport flit_rx(output rx_flit, output rx_crc_reject, output rx_fec_reject);

  modport rxbuf(output place_error);

  modport ctrl(
      input enable,
      input retrain_cmd,
      input retrain_limit,
      output state,
      output link_up,
      output rx_reversed,
      output rx_trained,
      output lane_fail,
      output ev_link_up,
      output ev_link_down,
      output ev_retrain,
      output ev_cold,
      output ev_train_fail
  );

endinterface
