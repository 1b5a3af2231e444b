// AXI4-Stream source model

module kur_axis_source
  import kur_pkg::*;
  import kur_tb_pkg::*;
#(
    parameter type axis_req_t = kur_pkg::ingress_req_t,
    parameter type axis_rsp_t = kur_pkg::ingress_rsp_t,
    parameter int unsigned DataW = IngressDataW,
    parameter string Name = "source",
    parameter string Port = "s_axis",
    parameter int unsigned RandomStream = 2,
    // The port's TREADY stays low while no job is active (a priori port)
    parameter bit ReadyNeedsJob = 0
) (
    input logic clk_i,
    input logic rst_ni,
    output axis_req_t axis_req_o,
    input axis_rsp_t axis_rsp_i
);

  typedef enum {
    ItemBeat,
    ItemGap,
    ItemResetMark
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    int unsigned cycles;
    ingress_user_t user;
    logic last;
    logic [DataW-1:0] data;
  } item_t;

  // Beats and settings
  item_t items[$];
  int position = 0;
  bit started = 0;
  int unsigned gap_percent = 0;
  int unsigned gap_left = 0;
  bit skip_idle = 0;
  longint unsigned random_state = 1;

  // Tallies for rate checks and cover points
  int unsigned beats_sent = 0;
  int unsigned beats_since_reset = 0;
  int unsigned total_beats = 0;
  bit beat_seen = 0;
  longint unsigned first_beat_cycle = 0;
  longint unsigned last_beat_cycle = 0;
  int unsigned random_idles = 0;
  int unsigned stalls = 0;
  int unsigned start_markers = 0;
  int unsigned resets_in_traffic = 0;
  int unsigned dropped_beats = 0;
  int unsigned first_cycle_beats = 0;
  int unsigned edges_since_release = 0;

  // Beat offered in the first cycle after a reset, followed to its handshake
  bit first_cycle_start = 0;
  bit first_cycle_waiting = 0;
  longint unsigned first_cycle_offer = 0;
  int unsigned first_cycle_taken = 0;

  function automatic void configure(longint unsigned seed, int unsigned percent);
    random_state = seed_state(seed, RandomStream);
    gap_percent  = percent > 100 ? 100 : percent;
  endfunction

  // Load ingress.txt; a missing file means an empty stream
  function automatic int load(string path);
    string lines[$];
    bit found;
    string word;
    item_t item;
    logic [8:0] user;
    read_lines(path, lines, found);
    if (!found) return -1;
    foreach (lines[i]) begin
      item = '{kind: ItemBeat, cycles: 0, user: '0, last: 1'b0, data: '0};
      word = first_word(lines[i]);
      if (word == "gap") begin
        item.kind = ItemGap;
        if (word_count(lines[i]) != 2 || $sscanf(lines[i], "gap %d", item.cycles) != 1)
          check_failed(Name, $sformatf("%s: cannot parse '%s'", path, lines[i]));
      end else if (word == "reset") begin
        item.kind = ItemResetMark;
      end else begin
        if (word_count(
                lines[i]
            ) != 3 || word_length(
                lines[i], 0
            ) != 3 || word_length(
                lines[i], 1
            ) != 1 || word_length(
                lines[i], 2
            ) != DataW / 4 || !is_hex_word(
                lines[i], 2
            ) || $sscanf(
                lines[i], "%h %h %h", user, item.last, item.data
            ) != 3)
          check_failed(Name, $sformatf("%s: cannot parse '%s'", path, lines[i]));
        item.user = user;
        total_beats++;
      end
      items.push_back(item);
    end
    return total_beats;
  endfunction

  // Start sending; at_once skips the random idle before the next beat, so
  // that a start right after a reset offers a beat in the first cycle
  function automatic void start(bit at_once = 0);
    started = 1;
    skip_idle = at_once;
    first_cycle_start = ReadyNeedsJob && at_once && rst_ni && edges_since_release == 0;
  endfunction

  // Fail a beat from the first cycle after reset that the block never took
  function automatic void check_first_cycle_taken();
    if (first_cycle_waiting)
      check_failed(Name, $sformatf(
                   "the beat offered in the first cycle after reset at cycle %0d was never taken",
                   first_cycle_offer));
  endfunction

  function automatic bit finished();
    for (int i = position; i < items.size(); i++) begin
      if (items[i].kind == ItemBeat) return 0;
    end
    return 1;
  endfunction

  // Skip to just past the next reset mark. Without a mark ahead only the
  // beat on the bus is dropped, because a beat presented before a reset must
  // never reach the block after it.
  function automatic void skip_after_reset();
    for (int i = position; i < items.size(); i++) begin
      if (items[i].kind == ItemResetMark) begin
        position = i + 1;
        return;
      end
    end
    if (axis_req_o.tvalid) begin
      position++;
      dropped_beats++;
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    axis_req_t request;
    bit accepted;

    if (!rst_ni) begin
      // Stop with the block; the next stream_start resumes
      if (first_cycle_waiting)
        check_failed(Name, $sformatf(
                     "a reset dropped the beat offered in the first cycle after reset at cycle %0d",
                     first_cycle_offer));
      first_cycle_start = 0;
      if (started && !finished()) resets_in_traffic++;
      if (started) skip_after_reset();
      started  = 0;
      gap_left = 0;
      beats_since_reset = 0;
      axis_req_o <= '0;
    end else begin
      request  = axis_req_o;
      accepted = axis_req_o.tvalid && axis_rsp_i.tready;

      // The block leaves reset on the third edge after the release and has
      // no job then, so a beat from the first cycle must still be waiting
      if (first_cycle_waiting && edges_since_release == 1) begin
        if (accepted)
          check_failed(Name, $sformatf(
                       "%s took the beat of the first cycle after reset on the edge that ends the reset",
                       Port));
        check_passed();
      end

      // Follow that beat to its handshake
      if (first_cycle_waiting && accepted) begin
        first_cycle_waiting = 0;
        first_cycle_taken++;
        note(Name, $sformatf(
             "beat offered in the first cycle after reset at cycle %0d (TUSER %h) taken after %0d cycles",
             first_cycle_offer,
             axis_req_o.tuser,
             cycle - first_cycle_offer));
        check_passed();
      end

      // Retire an accepted beat
      if (accepted) begin
        if (!beat_seen) first_beat_cycle = cycle;
        beat_seen = 1;
        last_beat_cycle = cycle;
        if (axis_req_o.tuser.start) start_markers++;
        beats_sent++;
        beats_since_reset++;
        position++;
      end else if (axis_req_o.tvalid) begin
        stalls++;
      end

      // Offer the next beat unless one is still waiting. A reset mark holds
      // the source until the reset, so that no beat meant for after it is
      // sent before it.
      if (!axis_req_o.tvalid || accepted) begin
        request = '0;
        while (position < items.size() && items[position].kind == ItemGap) begin
          gap_left += items[position].cycles;
          position++;
        end
        if (started && position < items.size() && items[position].kind == ItemBeat) begin
          if (gap_left > 0) begin
            gap_left--;
          end else if (!skip_idle && chance(random_state, gap_percent)) begin
            random_idles++;
          end else begin
            if (edges_since_release == 0) begin
              first_cycle_beats++;
              first_cycle_waiting = first_cycle_start;
              first_cycle_offer = cycle;
            end
            skip_idle = 0;
            request.tvalid = 1'b1;
            request.tdata  = items[position].data;
            request.tlast  = items[position].last;
            request.tuser  = items[position].user;
          end
        end
      end

      // A start right after the release promises a beat in the first cycle
      if (first_cycle_start && edges_since_release == 0) begin
        if (!request.tvalid)
          check_failed(Name, $sformatf(
                       "%s: a start at once after reset offered no beat in the first cycle", Port));
        note(Name, $sformatf("beat offered in the first cycle after reset (TUSER %h)", request.tuser));
        check_passed();
        first_cycle_start = 0;
      end

      axis_req_o <= request;
    end
  end

  // Protocol assertions on the block. The block leaves reset on the third
  // rising edge after rst_ni rises, so the first edge after the release must
  // still see tready low.
`ifndef SYNTHESIS
  always @(posedge clk_i) begin
    if (!rst_ni && reset_checks_armed && axis_rsp_i.tready !== 1'b0)
      check_failed(Name, $sformatf("%s tready is %b while rst_ni is low", Port, axis_rsp_i.tready));
    if (rst_ni && reset_checks_armed && edges_since_release == 0 && axis_rsp_i.tready !== 1'b0)
      check_failed(Name, $sformatf(
                   "%s tready is %b in the first cycle after reset", Port, axis_rsp_i.tready));
    edges_since_release <= rst_ni ? edges_since_release + 1 : 0;
  end

  ReadyKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(axis_rsp_i.tready))
  else check_failed(Name, $sformatf("%s tready unknown", Port));

  Backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axis_req_o.tvalid && !axis_rsp_i.tready);
`endif

endmodule
