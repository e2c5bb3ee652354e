module tb_replay_source (
    input  logic        clk,
    input  logic        rst_n,
    output logic [63:0] tdata,
    output logic [ 7:0] tkeep,
    output logic        tlast,
    output logic [ 5:0] tdest,
    output logic        tvalid,
    input  logic        tready
);

  import tb_top_pkg::*;

  typedef struct {
    int           channel;
    byte unsigned payload[];
    longint       first_cycle;
    longint       last_cycle;
  } packet_t;

  packet_t packets             [$];
  int      sent;
  int      valid_percent = 100;

  initial begin
    tvalid = 0;
    tlast  = 0;
    tdata  = '0;
    tkeep  = '0;
    tdest  = '0;
  end

  function automatic void enqueue(int channel, const ref byte unsigned payload[]);
    packet_t packet;
    packet.channel = channel;
    packet.payload = payload;
    packet.first_cycle = -1;
    packet.last_cycle = -1;
    packets.push_back(packet);
  endfunction

  function automatic bit idle();
    return sent >= packets.size();
  endfunction

  // DRIVER

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && sent < packets.size()) begin
        automatic int beats = (packets[sent].payload.size() + 7) / 8;
        for (int beat = 0; beat < beats; beat++) begin
          while (valid_percent < 100 && $urandom_range(
              99
          ) >= valid_percent) begin
            tvalid <= 1'b0;
            @(posedge clk);
          end
          for (int lane = 0; lane < 8; lane++) begin
            automatic int position = 8 * beat + lane;
            tdata[8*lane+:8] <= position < packets[sent].payload.size() ?
                packets[sent].payload[position] : 8'h00;
          end
          tkeep  <= beat == beats - 1 && packets[sent].payload.size() % 8 != 0 ?
              8'((1 << (packets[sent].payload.size() % 8)) - 1) : 8'hFF;
          tlast <= beat == beats - 1;
          tdest <= 6'(packets[sent].channel);
          tvalid <= 1'b1;
          do @(posedge clk); while (!(tready && rst_n));
          if (beat == 0) packets[sent].first_cycle = core_cycle;
          packets[sent].last_cycle = core_cycle;
        end
        tvalid <= 1'b0;
        tlast  <= 1'b0;
        sent++;
      end
    end
  end

endmodule
