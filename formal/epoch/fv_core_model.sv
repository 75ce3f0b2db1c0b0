// Main core, lockstep and recovery as the epoch unit sees them, with free choices as inputs
module fv_core_model
  import dor_pkg::*;
  import dor_epoch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Choices
  input logic issue_i,
  input logic issue_store_i,
  input logic issue_device_i,
  input logic issue_serial_i,
  input logic retire_i,
  input logic kill_i,
  input logic verify_i,
  input logic retry_i,
  input logic rollback_i,
  input logic hold_i,

  // State of the units under test
  input logic stall_i,
  input logic sb_full_i,
  input logic replay_active_i,
  input logic replay_own_i,
  input tag_t replay_tag_i,
  input logic replay_pending_i,
  input logic log_full_i,
  input logic rollback_allowed_i,
  input tag_t rollback_tag_i,

  output retire_t retire_o,
  output retire_t vret_o,
  output kill_t   kill_o,
  output rewind_t rewind_o,
  output logic    push_o,
  output tag_t    issue_tag_o,
  output logic    append_o,
  output logic    take_o,
  output tag_t    read_tag_o,
  output tag_t    verify_tag_o
);

  localparam int unsigned MaxInFlight = 3;
  localparam int unsigned MaxLag = 16;
  localparam int unsigned FlightW = 2;

  typedef logic [FlightW-1:0] flight_idx_t;

  tag_t issue_tag_q;
  tag_t retire_tag_q;
  tag_t verify_tag_q;
  logic serial_open_q;
  tag_t serial_tag_q;

  logic [MaxInFlight:0] flight_store_q;
  logic [MaxInFlight:0] flight_device_q;
  logic [MaxInFlight:0] flight_serial_q;
  logic [MaxInFlight:0] flight_read_q;

  tag_t        in_flight;
  tag_t        lag;
  flight_idx_t issue_idx;
  flight_idx_t retire_idx;
  logic        retire_go;
  logic        issue_go;
  logic        kill_go;
  logic        rewind_go;
  logic        verify_go;
  logic        oldest_read;
  logic        read_go;
  logic        replay_next_read;

  assign in_flight  = issue_tag_q - retire_tag_q;
  assign lag        = issue_tag_q - verify_tag_q;
  assign issue_idx  = issue_tag_q[FlightW-1:0];
  assign retire_idx = retire_tag_q[FlightW-1:0];

  // A device read leaves once it is the oldest and every older one is verified.
  // A re-executed read takes only its own entry.
  assign oldest_read = (in_flight != '0) && flight_device_q[retire_idx] &&
      !flight_read_q[retire_idx] && (verify_tag_q == retire_tag_q);
  assign read_go = oldest_read && !rewind_go &&
      (replay_active_i ? (replay_own_i && (replay_tag_i == retire_tag_q)) : !log_full_i);

  assign retire_go = retire_i && (in_flight != '0) && !rewind_go &&
      (!flight_device_q[retire_idx] || flight_read_q[retire_idx]);

  // A device read that has left is never killed, so its entry is taken again
  assign kill_go = kill_i && ((in_flight - tag_t'(retire_go)) != '0) && !rewind_go &&
      !read_go && !(flight_device_q[retire_idx] && flight_read_q[retire_idx]);

  assign rewind_go = (retry_i || (rollback_i && rollback_allowed_i)) && (in_flight == '0);

  // Re-executed tags are the same instructions, so a logged read comes back as a read
  assign replay_next_read = replay_pending_i;

  assign issue_go = issue_i && !stall_i && !kill_go && !rewind_go && !hold_i &&
      !(replay_next_read && !(issue_device_i && !issue_store_i)) &&
      (in_flight < tag_t'(MaxInFlight)) && (lag < tag_t'(MaxLag)) && !serial_open_q &&
      !(issue_store_i && sb_full_i) && !(issue_serial_i && (lag != '0));

  assign verify_go = verify_i && (verify_tag_q != retire_tag_q) && !rewind_go;

  always_comb begin
    retire_o = '0;
    retire_o.valid = retire_go;
    retire_o.tag = retire_tag_q;
    retire_o.store = flight_store_q[retire_idx];
    retire_o.dev_read = flight_device_q[retire_idx];
    retire_o.serial = flight_serial_q[retire_idx];

    vret_o = '0;
    vret_o.valid = verify_go;
    vret_o.tag = verify_tag_q;

    kill_o.valid = kill_go;
    kill_o.tag = retire_tag_q + tag_t'(retire_go);

    rewind_o.valid = rewind_go;
    rewind_o.rollback = !retry_i;
    rewind_o.tag = retry_i ? verify_tag_q : rollback_tag_i;
  end

  assign push_o = issue_go && issue_store_i;
  assign issue_tag_o = issue_tag_q;
  assign append_o = read_go && !replay_active_i;
  assign take_o = read_go && replay_active_i;
  assign read_tag_o = retire_tag_q;
  assign verify_tag_o = verify_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_tag_q <= ResetTag;
      retire_tag_q <= ResetTag;
      verify_tag_q <= ResetTag;
      serial_open_q <= 1'b0;
      serial_tag_q <= '0;
      flight_store_q <= '0;
      flight_device_q <= '0;
      flight_serial_q <= '0;
      flight_read_q <= '0;
    end else begin
      if (issue_go) begin
        issue_tag_q <= issue_tag_q + tag_t'(1);
        flight_store_q[issue_idx] <= issue_store_i;
        flight_device_q[issue_idx] <= issue_device_i && !issue_store_i;
        flight_serial_q[issue_idx] <= issue_serial_i;
        flight_read_q[issue_idx] <= 1'b0;
      end
      if (issue_go && issue_serial_i) begin
        serial_open_q <= 1'b1;
        serial_tag_q  <= issue_tag_q;
      end
      if (read_go) begin
        flight_read_q[retire_idx] <= 1'b1;
      end
      if (retire_go) begin
        retire_tag_q <= retire_tag_q + tag_t'(1);
      end
      if (verify_go) begin
        verify_tag_q <= verify_tag_q + tag_t'(1);
        if (serial_open_q && (verify_tag_q == serial_tag_q)) begin
          serial_open_q <= 1'b0;
        end
      end
      if (kill_go) begin
        issue_tag_q <= kill_o.tag;
        if (serial_open_q && tag_ge(serial_tag_q, kill_o.tag)) begin
          serial_open_q <= 1'b0;
        end
      end
      if (rewind_go) begin
        issue_tag_q <= rewind_o.tag;
        retire_tag_q <= rewind_o.tag;
        verify_tag_q <= rewind_o.tag;
        serial_open_q <= 1'b0;
      end
    end
  end

endmodule
