// Channelizer NCO update probe

module ctr_chan_probe
  import ctr_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         frame_valid_i,
    input sample_time_t frame_time_i,
    input logic         trk_update_valid_i,
    input nco_update_t  trk_update_i
);

  logic            frame_seen_q;
  sample_time_t    frame_time_q;
  logic            late;
  longint unsigned checked;
  longint unsigned late_count;
  longint          lead_min;

  // Keep the time of the latest frame since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_seen_q <= 1'b0;
      frame_time_q <= '0;
    end else if (frame_valid_i) begin
      frame_seen_q <= 1'b1;
      frame_time_q <= frame_time_i;
    end
  end

  // An update is late once the frame of its epoch has come, in this cycle or before
  always_comb begin
    late = 1'b0;
    if (trk_update_valid_i) begin
      if (frame_valid_i && time_reached(frame_time_i, trk_update_i.epoch)) late = 1'b1;
      if (frame_seen_q && time_reached(frame_time_q, trk_update_i.epoch)) late = 1'b1;
    end
  end

  TrackUpdateBeforeEpoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !late)
  else
    $error(
        "slot %0d NCO update for epoch %h reached the channelizer at frame time %h",
        trk_update_i.slot,
        trk_update_i.epoch,
        frame_valid_i ? frame_time_i : frame_time_q
    );

  // Count the updates and the least lead before the epoch, in samples
  initial begin
    checked = 0;
    late_count = 0;
    lead_min = longint'(1) << (TIME_W - 1);
  end

  always @(posedge clk_i) begin
    if (rst_ni && trk_update_valid_i) begin
      checked++;
      if (late) late_count++;
      if (frame_seen_q &&
          longint'(signed'(TIME_W'(trk_update_i.epoch - frame_time_q))) < lead_min) begin
        lead_min = longint'(signed'(TIME_W'(trk_update_i.epoch - frame_time_q)));
      end
    end
  end

  final begin
    if (checked != 0) begin
      $display("channelizer probe: %0d tracking NCO updates, %0d after their epoch, least lead %0d samples",
               checked, late_count, lead_min);
    end else begin
      $display("channelizer probe: no tracking NCO update");
    end
  end

endmodule
