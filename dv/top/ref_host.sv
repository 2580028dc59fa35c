// Host port reference model

package kgw_ref_host_pkg;
  timeunit 1ns; timeprecision 1ps;

  typedef byte unsigned host_bytes_t[$];

  localparam int HOST_PORTS = 2;
  localparam int HOST_CLASSES = 8;
  localparam longint NS_PER_SECOND = 1_000_000_000;
  localparam int HOST_MIN_LENGTH = 14;
  localparam int HOST_MAX_LENGTH = 1522;
  localparam int HOST_CELL_BYTES = 32;

  // Drop reasons of the host port and the egress scheduler
  localparam int HOST_DROP_MALFORMED = 2;
  localparam int HOST_DROP_NO_BUFFER = 4;
  localparam int HOST_DROP_CONGESTED = 5;
  localparam int HOST_DROP_MAC_ERROR = 8;
  localparam int HOST_DROP_LENGTH = 9;
  localparam int HOST_DROP_OVERSIZE = 19;

  // Message types
  localparam int HOST_TYPE_SEND = 1;
  localparam int HOST_TYPE_RECEIVED = 2;
  localparam int HOST_TYPE_REPORT = 3;

  // Verdict of a message that host_in discards while it resynchronizes after reset
  localparam int HOST_RESYNC = -1;

  // PTP view of a linear time, which the time base keeps equal to seconds x 10^9 + nanoseconds
  class ptp_time;
    longint seconds;
    longint nanos;

    function new(longint linear_ns = 0);
      seconds = linear_ns / NS_PER_SECOND;
      nanos = linear_ns % NS_PER_SECOND;
    endfunction

    // Add a signed correction with a carry into or a borrow from the seconds
    function ptp_time corrected(longint correction);
      ptp_time result = new();
      result.seconds = seconds;
      result.nanos = nanos + correction;
      while (result.nanos >= NS_PER_SECOND) begin
        result.nanos -= NS_PER_SECOND;
        result.seconds++;
      end
      while (result.nanos < 0) begin
        result.nanos += NS_PER_SECOND;
        result.seconds--;
      end
      result.seconds &= 64'hFFFF_FFFF_FFFF;
      return result;
    endfunction
  endclass

  // One message on a host stream, as words and the tkeep of its last beat
  class host_message_words;
    bit [31:0] words[$];
    bit [3:0]  last_keep;
    bit        header_last;
    longint    first_clock;
    longint    last_clock;

    function int kind();
      return int'(words[0][3:0]);
    endfunction

    function string describe();
      return $sformatf("type %0d header 0x%08h, %0d words", words.size() > 0 ? words[0][3:0] : 0,
                       words.size() > 0 ? words[0] : 0, words.size());
    endfunction

    // Same words, with only the valid lanes of the last word compared
    function bit same(host_message_words other, output string problem);
      if (words.size() != other.words.size()) begin
        problem = $sformatf("%0d words, expected %0d", other.words.size(), words.size());
        return 1'b0;
      end
      if (last_keep != other.last_keep) begin
        problem = $sformatf("tkeep 0x%0h on the last word, expected 0x%0h", other.last_keep, last_keep);
        return 1'b0;
      end
      foreach (words[i]) begin
        bit [31:0] mask = '1;
        if (i == words.size() - 1) for (int j = 0; j < 4; j++) mask[8*j+:8] = {8{last_keep[j]}};
        if ((words[i] & mask) != (other.words[i] & mask)) begin
          problem = $sformatf("word %0d is 0x%08h, expected 0x%08h", i, other.words[i], words[i]);
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction
  endclass

  // Frame bytes into words in the order of the block's streams
  function automatic void pack_words(const ref host_bytes_t data, ref bit [31:0] words[$], output bit [3:0] keep);
    keep = 4'hF;
    for (int offset = 0; offset < data.size(); offset += 4) begin
      bit [31:0] word = '0;
      keep = '0;
      for (int j = 0; j < 4 && offset + j < data.size(); j++) begin
        word[8*j+:8] = data[offset+j];
        keep[j] = 1'b1;
      end
      words.push_back(word);
    end
  endfunction

  // Frame sent by the host, with the header fields the model needs
  class ref_host_frame;
    int           serial;
    bit [31:0]    header;
    host_bytes_t  data;

    // Faults a test can put into the message
    bit           tlast_on_header;
    bit           keep_override;
    bit [3:0]     last_keep;

    function int ports();
      return int'(header[5:4]);
    endfunction

    function int tc();
      return int'(header[10:8]);
    endfunction

    function bit stamped();
      return header[15];
    endfunction

    function bit [7:0] tag();
      return header[23:16];
    endfunction

    function int cells();
      return (data.size() + HOST_CELL_BYTES - 1) / HOST_CELL_BYTES;
    endfunction

    // Beats of the message. A header with tlast carries no frame.
    function void beats(ref bit [31:0] words[$], ref bit [3:0] keeps[$], ref bit lasts[$]);
      bit [31:0] frame_words[$];
      bit [3:0] keep;
      words.push_back(header);
      keeps.push_back(4'hF);
      lasts.push_back(tlast_on_header);
      if (tlast_on_header) return;
      pack_words(data, frame_words, keep);
      if (keep_override) begin
        keep = last_keep;
        if (keep == 4'h0) frame_words.push_back(32'h0);
      end
      foreach (frame_words[i]) begin
        words.push_back(frame_words[i]);
        keeps.push_back(i == frame_words.size() - 1 ? keep : 4'hF);
        lasts.push_back(i == frame_words.size() - 1);
      end
    endfunction
  endclass

  // Copy of a host frame expected on a port
  class ref_host_copy;
    ref_host_frame frame;
    int            port;
    bit            express;
    bit            seen;
  endclass

  // Egress timestamp report, or drop report when status is not 0
  class ref_host_report;
    int        port;
    bit        preemptable;
    bit [7:0]  tag;
    int        status;
    ptp_time   stamp;

    function host_message_words message();
      host_message_words result = new();
      bit [31:0] word = '0;
      word[3:0] = 4'(HOST_TYPE_REPORT);
      word[4] = 1'(port);
      word[5] = (status == 0) ? preemptable : 1'b0;
      word[15:8] = tag;
      word[20:16] = 5'(status);
      result.words.push_back(word);
      result.words.push_back((status == 0) ? 32'(stamp.nanos) : 32'h0);
      result.words.push_back((status == 0) ? stamp.seconds[31:0] : 32'h0);
      result.words.push_back((status == 0) ? {16'h0, stamp.seconds[47:32]} : 32'h0);
      result.last_keep = 4'hF;
      return result;
    endfunction
  endclass

  // Frame received on a port that the block must deliver to the host
  class ref_host_received;
    int           port;
    bit           preemptable;
    host_bytes_t  data;
    longint       first_beat_ns;
    ptp_time      stamp;
    bit           seen;

    function host_message_words message();
      host_message_words result = new();
      bit [31:0] word = '0;
      word[3:0] = 4'(HOST_TYPE_RECEIVED);
      word[4] = 1'(port);
      word[5] = preemptable;
      word[27:16] = 12'(data.size());
      result.words.push_back(word);
      result.words.push_back(32'(stamp.nanos));
      result.words.push_back(stamp.seconds[31:0]);
      result.words.push_back({16'h0, stamp.seconds[47:32]});
      pack_words(data, result.words, result.last_keep);
      return result;
    endfunction
  endclass

  // Host port with the class configuration of both egress schedulers
  class ref_host_port;
    bit                express[HOST_PORTS][HOST_CLASSES];
    int                max_length[HOST_PORTS][HOST_CLASSES];
    longint            ingress_latency[HOST_PORTS];
    longint            egress_latency[HOST_PORTS];
    int                drops[HOST_PORTS][32];
    ref_host_copy      copies[int][HOST_PORTS];
    ref_host_report    drop_reports[$];
    int                timestamp_oversize;
    ref_host_received  received[$];
    ref_host_frame     resync_discarded[$];

    // Account 256 model, for tests that hold every cell at the ports
    bit                account_checked;
    int                account_cells;
    int                account_limit = 1024;

    function new();
      reset();
    endfunction

    // Reset values of the host port and the class configuration
    function void reset();
      for (int p = 0; p < HOST_PORTS; p++) begin
        ingress_latency[p] = 0;
        egress_latency[p] = 0;
        for (int t = 0; t < HOST_CLASSES; t++) begin
          express[p][t] = (t >= 6);
          max_length[p][t] = HOST_MAX_LENGTH;
        end
      end
    endfunction

    function void count(int port, int reason);
      drops[port][reason]++;
    endfunction

    // Drop reason of a frame from the host, in the order of the host ingress checks
    function int verdict(ref_host_frame frame);
      bit [3:0] keep = frame.keep_override ? frame.last_keep : 4'hF;
      if (frame.header[3:0] != 4'(HOST_TYPE_SEND) || frame.ports() == 0 || frame.tlast_on_header) return HOST_DROP_MALFORMED;
      if (frame.keep_override && !(keep inside {4'h0, 4'h1, 4'h3, 4'h7, 4'hF})) return HOST_DROP_MALFORMED;
      if (frame.keep_override && keep == 4'h0) return HOST_DROP_MAC_ERROR;
      if (frame.data.size() < HOST_MIN_LENGTH || frame.data.size() > HOST_MAX_LENGTH) return HOST_DROP_LENGTH;
      if (account_checked) begin
        if (account_cells + frame.cells() * $countones(frame.ports()) > account_limit) return HOST_DROP_NO_BUFFER;
      end
      return 0;
    endfunction

    // Take one frame from the host and make its copies for the ports, or its drops and drop reports.
    // The message that holds the first tlast after reset is discarded without a count or a report.
    function int send(ref_host_frame frame, bit resynchronizing = 1'b0);
      int reason;
      if (resynchronizing) begin
        resync_discarded.push_back(frame);
        return HOST_RESYNC;
      end
      reason = verdict(frame);
      if (reason == HOST_DROP_MALFORMED && (frame.header[3:0] != 4'(HOST_TYPE_SEND) || frame.ports() == 0
                                            || frame.tlast_on_header)) begin
        count(0, reason);
        return reason;
      end
      for (int p = 0; p < HOST_PORTS; p++) begin
        if (!frame.ports()[p]) continue;
        if (reason != 0) begin
          count(p, reason);
          if (frame.stamped()) begin
            ref_host_report report = new();
            report.port = p;
            report.tag = frame.tag();
            report.status = reason;
            drop_reports.push_back(report);
          end
          continue;
        end
        if (account_checked) account_cells += frame.cells();
        if (frame.data.size() > max_length[p][frame.tc()]) begin
          count(p, HOST_DROP_OVERSIZE);
          if (frame.stamped()) oversize_report(p, frame);
          continue;
        end
        begin
          ref_host_copy copy = new();
          copy.frame = frame;
          copy.port = p;
          copy.express = express[p][frame.tc()];
          copies[frame.serial][p] = copy;
        end
      end
      return reason;
    endfunction

    // Drop report of a tagged copy that the egress scheduler drops as oversize, counted in TIMESTAMP_OVERSIZE
    function void oversize_report(int port, ref_host_frame frame);
      ref_host_report report = new();
      report.port = port;
      report.tag = frame.tag();
      report.status = HOST_DROP_OVERSIZE;
      drop_reports.push_back(report);
      timestamp_oversize++;
    endfunction

    // Egress timestamp report of a copy whose first word was taken at a linear time
    function ref_host_report egress_report(ref_host_copy copy, bit preemptable, longint first_word_ns);
      ref_host_report report = new();
      ptp_time raw = new(first_word_ns);
      report.port = copy.port;
      report.preemptable = preemptable;
      report.tag = copy.frame.tag();
      report.status = 0;
      report.stamp = raw.corrected(egress_latency[copy.port]);
      return report;
    endfunction

    // Frame for the host whose first beat was taken at a linear time
    function ref_host_received receive(int port, bit preemptable, host_bytes_t data, longint first_beat_ns);
      ref_host_received frame = new();
      ptp_time raw = new(first_beat_ns);
      frame.port = port;
      frame.preemptable = preemptable;
      frame.data = data;
      frame.first_beat_ns = first_beat_ns;
      frame.stamp = raw.corrected(-ingress_latency[port]);
      received.push_back(frame);
      return frame;
    endfunction
  endclass

endpackage
