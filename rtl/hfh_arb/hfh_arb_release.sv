// Release side of the ahead buffer: parked items in turn order and the reader that sends them out.
module hfh_arb_release #(
    parameter hfh_pkg::hfh_cfg_t CFG = hfh_pkg::HFH_CFG,
    localparam int unsigned CHANNELS = CFG.channels
) (
    input logic clk,
    input logic rst_n,

    // Engine items
    input  logic               [1:0] park_valid,
    input  hfh_arb_pkg::park_t       parks             [2],
    output logic               [4:0] park_free,
    output logic                     session_sent_valid,
    output hfh_pkg::chan_t           session_sent,

    // Turn of each channel, and the turns that advance this cycle
    input hfh_arb_pkg::ticket_t       serving        [CHANNELS],
    input logic                 [1:0] advance_valid,
    input hfh_pkg::chan_t             advance_channel[       2],

    // Row reads from the buffer RAM
    output logic read_request,
    input logic read_grant,
    output hfh_arb_pkg::page_t read_page,
    output hfh_arb_pkg::row_t read_row,
    input logic [hfh_arb_pkg::ROW_DATA_W-1:0] read_data,  // a cycle after the grant
    input hfh_arb_pkg::page_t read_link,  // page linked from read_page
    input logic desc_waits,  // read_page's descriptor is not yet written

    // Releases to the deferred source
    output logic                   release_valid,
    input  logic                   release_ready,
    output hfh_arb_pkg::src_beat_t release_beat,
    output logic                   skip_valid,
    output hfh_pkg::chan_t         skip_channel,
    output logic                   page_freed_valid,   // the reader left a page of a parked item
    output hfh_pkg::chan_t         page_freed_channel
);

  import hfh_pkg::*;
  import hfh_arb_pkg::*;

  localparam int unsigned CHAN_IDX_W = clog2_min1(CHANNELS);

  typedef struct packed {
    logic  valid;
    logic  ready;
    logic  busy;   // being read
    park_t item;
  } park_entry_t;

  typedef enum logic [1:0] {
    READ_IDLE = 2'd0,
    READ_DESC = 2'd1,
    READ_DATA = 2'd2
  } read_state_e;

  // PARKING
  park_entry_t park_table[PARK_ENTRIES];
  logic [PARK_ENTRIES-1:0] park_ready_mask;
  logic pick_any;
  logic [PARK_W-1:0] pick;
  logic [PARK_W-1:0] pick_rr;
  logic [PARK_W-1:0] engine_slot[2];

  // READER
  read_state_e read_state;
  logic read_pending;
  logic take_item;
  // The page count of an item is for the engine's release count only
  /* verilator lint_off UNUSEDSIGNAL */
  park_t item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PARK_W-1:0] read_slot;
  chan_t read_channel;
  ticket_t read_ticket;
  logic read_follow;  // the next row is on the page linked from this one
  logic follow_now;
  logic [6:0] read_packets;
  stored_desc_t read_desc;
  pos_t read_left;
  logic read_first;
  logic [ROW_DATA_W-1:0] row_data;
  logic row_fresh;  // a data row arrives from the RAM this cycle
  logic [1:0] row_beats;
  logic [1:0] row_avail;
  logic row_index;
  logic token_valid;
  src_beat_t token_beat;
  logic beat_go;
  logic packet_end;
  logic read_yield;
  logic read_done;

  // PARKING
  // An item becomes ready when its ticket is the channel's turn, checked at entry and on every
  // advance.
  always_comb begin
    logic found;
    park_free = '0;
    for (int index = 0; index < int'(PARK_ENTRIES); index++) begin
      park_free = park_free + 5'(!park_table[index].valid);
    end
    engine_slot[0] = '0;
    engine_slot[1] = '0;
    for (int index = PARK_ENTRIES - 1; index >= 0; index--) begin
      if (!park_table[index].valid) begin
        engine_slot[0] = PARK_W'(index);
      end
    end
    found = 1'b0;
    for (int index = 0; index < int'(PARK_ENTRIES); index++) begin
      if (!park_table[index].valid && PARK_W'(index) != engine_slot[0] && !found) begin
        engine_slot[1] = PARK_W'(index);
        found = 1'b1;
      end
    end
    for (int index = 0; index < int'(PARK_ENTRIES); index++) begin
      park_ready_mask[index] = park_table[index].valid && park_table[index].ready &&
          !park_table[index].busy;
    end
    // Round robin over ready items, so one long run does not hold the others back
    pick_any = 1'b0;
    pick     = pick_rr;
    for (int offset = PARK_ENTRIES - 1; offset >= 0; offset--) begin
      if (park_ready_mask[PARK_W'(unsigned'(int'(pick_rr) + offset))]) begin
        pick_any = 1'b1;
        pick     = PARK_W'(unsigned'(int'(pick_rr) + offset));
      end
    end
  end

  function automatic logic ready_now(input chan_t channel, input ticket_t ticket,
                                     input ticket_t turn, input logic [1:0] adv,
                                     input chan_t adv_chan[2]);
    logic result;
    result = (turn == ticket);
    for (int index = 0; index < 2; index++) begin
      if (adv[index] && adv_chan[index] == channel && turn + 1'b1 == ticket) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < int'(PARK_ENTRIES); index++) begin
        park_table[index].valid <= 1'b0;
        park_table[index].ready <= 1'b0;
        park_table[index].busy  <= 1'b0;
      end
      pick_rr <= '0;
    end else begin
      for (int index = 0; index < int'(PARK_ENTRIES); index++) begin
        for (int adv = 0; adv < 2; adv++) begin
          if (advance_valid[adv] && park_table[index].valid &&
              park_table[index].item.channel == advance_channel[adv] &&
              serving[advance_channel[adv][CHAN_IDX_W-1:0]] + 1'b1 == park_table[index].item.ticket)
          begin
            park_table[index].ready <= 1'b1;
          end
        end
      end
      if (take_item) begin
        park_table[pick].busy <= 1'b1;
        pick_rr               <= pick + 1'b1;
        if (item.kind != PARK_LIST) begin
          park_table[pick].valid <= 1'b0;
        end
      end
      // A run of several packets goes back to its place after each one
      if (read_yield) begin
        park_table[read_slot].busy         <= 1'b0;
        park_table[read_slot].item.page    <= read_link;
        park_table[read_slot].item.packets <= read_packets - 1'b1;
      end
      if (read_done) begin
        park_table[read_slot].valid <= 1'b0;
        park_table[read_slot].busy  <= 1'b0;
      end
      for (int index = 0; index < 2; index++) begin
        if (park_valid[index]) begin
          park_table[engine_slot[index]].valid <= 1'b1;
          park_table[engine_slot[index]].busy <= 1'b0;
          park_table[engine_slot[index]].item <= parks[index];
          park_table[engine_slot[index]].ready <= ready_now(
              parks[index].channel,
              parks[index].ticket,
              serving[parks[index].channel[CHAN_IDX_W-1:0]],
              advance_valid,
              advance_channel
          );
        end
      end
    end
  end

  // READER
  // One packet at a time. A row is read when the row register empties, and leaves as two beats.
  // The first beat of a row leaves straight from the RAM output, so back-to-back rows take two
  // cycles each. A descriptor row still on its way to the RAM is waited for (desc_waits).
  assign item = park_table[pick].item;
  assign take_item = (read_state == READ_IDLE) && pick_any && !token_valid && (row_beats == '0);

  assign read_left = read_desc.bytes;
  assign follow_now = (read_state == READ_DATA) && read_follow && (row_beats == '0) && !read_pending;

  always_comb begin
    read_request = 1'b0;
    if (read_state == READ_DESC && !read_pending && !desc_waits) begin
      read_request = 1'b1;
    end else if (read_state == READ_DATA && !read_pending && !read_follow &&
                 read_left > pos_t'(row_beats) * 16 &&
                 (row_beats == '0 || (row_beats == 2'd1 && beat_go))) begin
      read_request = 1'b1;
    end
  end

  assign row_fresh  = (read_state == READ_DATA) && read_pending;
  assign row_avail  = row_fresh ? ((read_left > pos_t'(16)) ? 2'd2 : 2'd1) : row_beats;
  assign beat_go    = (row_avail != '0) && release_ready && !token_valid;
  assign packet_end = beat_go && (read_left <= pos_t'(16));
  assign read_yield = (read_state == READ_DATA) && packet_end && (read_packets != 7'd1);
  assign read_done  = (read_state == READ_DATA) && packet_end && (read_packets == 7'd1);

  // A page is freed when the reader leaves it or its packet ends in it
  assign page_freed_valid   = follow_now || packet_end;
  assign page_freed_channel = read_channel;

  always_comb begin
    src_beat_t beat;
    beat = '0;
    beat.channel = read_channel;
    beat.ticket = read_ticket;
    beat.beat.source = 3'(DEFERRED_SOURCE);
    beat.beat.first = read_first;
    beat.beat.desc = read_desc.desc;
    beat.beat.data    = row_fresh ? read_data[MRG_DATA_W-1:0] :
        row_index ? row_data[ROW_DATA_W-1:MRG_DATA_W] : row_data[MRG_DATA_W-1:0];
    beat.beat.bytes = (read_left >= pos_t'(16)) ? 5'd16 : 5'(read_left);
    beat.beat.last = (read_left <= pos_t'(16));
    beat.beat.aborted = beat.beat.last && read_desc.aborted;
    beat.reported = beat.beat.last && read_desc.reported;
    beat.advance = beat.beat.last && (read_packets == 7'd1);
    release_valid = token_valid || (row_avail != '0);
    release_beat = token_valid ? token_beat : beat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state         <= READ_IDLE;
      read_pending       <= 1'b0;
      read_follow        <= 1'b0;
      row_beats          <= '0;
      row_index          <= 1'b0;
      token_valid        <= 1'b0;
      skip_valid         <= 1'b0;
      session_sent_valid <= 1'b0;
    end else begin
      skip_valid         <= 1'b0;
      session_sent_valid <= 1'b0;
      read_pending       <= read_grant;
      if (token_valid && release_ready) begin
        token_valid <= 1'b0;
      end
      if (read_grant && read_state == READ_DATA && read_row == row_t'(PAGE_ROWS - 1)) begin
        read_follow <= 1'b1;
      end
      if (follow_now) begin
        read_follow <= 1'b0;
      end

      unique case (read_state)
        READ_IDLE: begin
          if (take_item) begin
            read_follow <= 1'b0;
            unique case (item.kind)
              PARK_LIST: read_state <= READ_DESC;
              PARK_TOKEN: begin
                token_valid        <= 1'b1;
                session_sent_valid <= (item.token_kind == TOKEN_SESSION);
              end
              default:   skip_valid <= 1'b1;
            endcase
          end
        end

        READ_DESC: begin
          if (read_pending) begin
            read_state <= READ_DATA;
          end
        end

        READ_DATA: begin
          if (beat_go) begin
            row_beats <= row_avail - 1'b1;
            row_index <= 1'b1;
            if (packet_end) begin
              row_beats   <= '0;
              read_follow <= 1'b0;
              read_state  <= READ_IDLE;
            end
          end else if (read_pending) begin
            row_beats <= row_avail;
            row_index <= 1'b0;
          end
        end

        default: read_state <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take_item) begin
      read_slot                       <= pick;
      read_channel                    <= item.channel;
      read_ticket                     <= item.ticket;
      read_page                       <= item.page;
      read_row                        <= '0;
      read_packets                    <= item.packets;
      token_beat                      <= '0;
      token_beat.channel              <= item.channel;
      token_beat.ticket               <= item.ticket;
      token_beat.advance              <= 1'b1;
      token_beat.beat.source          <= 3'(DEFERRED_SOURCE);
      token_beat.beat.first           <= 1'b1;
      token_beat.beat.last            <= 1'b1;
      token_beat.beat.desc.token      <= 1'b1;
      token_beat.beat.desc.token_kind <= item.token_kind;
      token_beat.beat.desc.channel    <= item.channel;
      token_beat.beat.desc.first_seq  <= item.seq;
      session_sent                    <= item.channel;
      skip_channel                    <= item.channel;
    end
    if (read_grant) begin
      read_row <= read_row + 1'b1;
    end
    if (follow_now) begin
      read_page <= read_link;
    end
    if (read_state == READ_DESC && read_pending) begin
      read_desc  <= stored_desc_t'(read_data[$bits(stored_desc_t)-1:0]);
      read_first <= 1'b1;
    end
    if (read_state == READ_DATA && read_pending) begin
      row_data <= read_data;
    end
    if (beat_go) begin
      read_first      <= 1'b0;
      read_desc.bytes <= (read_left > pos_t'(16)) ? read_left - pos_t'(16) : '0;
      if (packet_end) begin
        read_packets <= read_packets - 1'b1;
        read_page    <= read_link;
        read_row     <= '0;
      end
    end
  end

  // ASSERTIONS
`ifdef HFH_ASSERT
  assert property (@(posedge clk) disable iff (!rst_n) park_valid[0] |-> !park_table[engine_slot[0]].valid)
  else $error("hfh_arb_release: engine item without a free parking place");
  assert property (@(posedge clk) disable iff (!rst_n)
                   park_valid[1] |-> !park_table[engine_slot[1]].valid && engine_slot[1] != engine_slot[0])
  else $error("hfh_arb_release: second engine item without a free parking place");
  assert property (@(posedge clk) disable iff (!rst_n) release_valid && !release_ready |=>
                   release_valid && $stable(
      release_beat
  ))
  else $error("hfh_arb_release: release beat changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> read_state != READ_IDLE)
  else $error("hfh_arb_release: row read with no item");
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_pending && read_state == READ_DATA |-> row_beats == '0)
  else $error("hfh_arb_release: row read over one still leaving");
`endif

endmodule
