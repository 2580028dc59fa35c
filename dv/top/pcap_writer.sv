// Capture files and ingress cases

package pcap_pkg;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned MAGIC_MICRO = 32'hA1B2C3D4;
  localparam int unsigned MAGIC_NANO = 32'hA1B23C4D;
  localparam int unsigned LINKTYPE_ETHERNET = 1;
  localparam int ABSENT = -1;

  // Nanosecond pcap of Ethernet frames without FCS
  class pcap_writer;
    string path;
    int    fd;
    int    frames;

    function bit open(string path);
      this.path = path;
      frames = 0;
      fd = $fopen(path, "wb");
      if (fd == 0) begin
        $display("ERROR pcap: cannot open %s for writing", path);
        return 1'b0;
      end
      put32(MAGIC_NANO);
      put16(2);
      put16(4);
      put32(0);
      put32(0);
      put32(65535);
      put32(LINKTYPE_ETHERNET);
      return 1'b1;
    endfunction

    function void put16(int unsigned value);
      $fwrite(fd, "%c%c", value[7:0], value[15:8]);
    endfunction

    function void put32(int unsigned value);
      $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    // Returns the frame number that tshark will show
    function int write(byte unsigned data[$], longint unsigned timestamp_ns);
      if (fd == 0) return 0;
      put32(int'(timestamp_ns / 64'd1000000000));
      put32(int'(timestamp_ns % 64'd1000000000));
      put32(data.size());
      put32(data.size());
      foreach (data[i]) $fwrite(fd, "%c", data[i]);
      frames++;
      return frames;
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // Reads classic pcap in either byte order and either time resolution
  class pcap_reader;
    string path;
    int    fd;
    bit    swapped;
    bit    nano;
    int    frames;

    function int get8();
      return $fgetc(fd);
    endfunction

    function bit get32(output int unsigned value);
      int b[4];
      for (int i = 0; i < 4; i++) begin
        b[i] = $fgetc(fd);
        if (b[i] < 0) return 1'b0;
      end
      if (swapped) value = {b[0][7:0], b[1][7:0], b[2][7:0], b[3][7:0]};
      else value = {b[3][7:0], b[2][7:0], b[1][7:0], b[0][7:0]};
      return 1'b1;
    endfunction

    function bit open(string path);
      int unsigned magic;
      int unsigned word;
      this.path = path;
      frames = 0;
      fd = $fopen(path, "rb");
      if (fd == 0) begin
        $display("ERROR pcap: cannot open %s", path);
        return 1'b0;
      end
      swapped = 1'b0;
      if (!get32(magic)) begin
        $display("ERROR pcap: %s is empty", path);
        return 1'b0;
      end
      if (magic == 32'hD4C3B2A1 || magic == 32'h4D3CB2A1) begin
        swapped = 1'b1;
        magic = {magic[7:0], magic[15:8], magic[23:16], magic[31:24]};
      end
      if (magic != MAGIC_MICRO && magic != MAGIC_NANO) begin
        $display("ERROR pcap: %s has magic %08h, not a classic pcap", path, magic);
        return 1'b0;
      end
      nano = (magic == MAGIC_NANO);
      for (int i = 0; i < 4; i++) void'(get32(word));
      if (!get32(word) || word != LINKTYPE_ETHERNET) begin
        $display("ERROR pcap: %s is not of link type Ethernet", path);
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // Returns 0 at the end of the file
    function bit next(ref byte unsigned data[$], output longint unsigned timestamp_ns);
      int unsigned seconds;
      int unsigned fraction;
      int unsigned captured;
      int unsigned original;
      data.delete();
      if (fd == 0 || !get32(seconds)) return 1'b0;
      if (!get32(fraction) || !get32(captured) || !get32(original)) begin
        $display("ERROR pcap: %s ends inside a record header", path);
        return 1'b0;
      end
      for (int unsigned i = 0; i < captured; i++) begin
        int value = get8();
        if (value < 0) begin
          $display("ERROR pcap: %s ends inside frame %0d", path, frames + 1);
          return 1'b0;
        end
        data.push_back(byte'(value));
      end
      if (captured != original) $display("ERROR pcap: frame %0d of %s was cut by the snap length", frames + 1, path);
      timestamp_ns = longint'(seconds) * 64'd1000000000 + longint'(fraction) * (nano ? 64'd1 : 64'd1000);
      frames++;
      return 1'b1;
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // Fields that decode_pcap.py compares with tshark, one row per frame
  class frame_fields;
    int frame;
    int vid = ABSENT;
    int pcp = ABSENT;
    int rtag_sequence = ABSENT;
    int ethertype = ABSENT;
    int ptp_type = ABSENT;
    int ptp_sequence = ABSENT;

    // Read the fields by byte offset (802.1Q tag at 12, R-TAG after it, PTP header after the last tag)
    function void parse(byte unsigned data[$]);
      int offset = 12;
      int type_value;
      if (data.size() < 14) return;
      type_value = word16(data, offset);
      if (type_value == 'h8100 && data.size() >= offset + 6) begin
        pcp = int'(data[offset+2][7:5]);
        vid = word16(data, offset + 2) & 'hFFF;
        offset += 4;
        type_value = word16(data, offset);
      end
      if (type_value == 'hF1C1 && data.size() >= offset + 8) begin
        rtag_sequence = word16(data, offset + 4);
        offset += 6;
        type_value = word16(data, offset);
      end
      ethertype = type_value;
      offset += 2;
      if (type_value == 'h88F7 && data.size() >= offset + 34) begin
        ptp_type = int'(data[offset][3:0]);
        ptp_sequence = word16(data, offset + 30);
      end
    endfunction

    static function int word16(byte unsigned data[$], int offset);
      return int'({data[offset], data[offset+1]});
    endfunction

    function string row();
      return $sformatf("%0d,%s,%s,%s,%s,%s,%s", frame, text(vid), text(pcp), text(rtag_sequence),
                       hex(ethertype), text(ptp_type), text(ptp_sequence));
    endfunction

    static function string text(int value);
      return (value == ABSENT) ? "" : $sformatf("%0d", value);
    endfunction

    static function string hex(int value);
      return (value == ABSENT) ? "" : $sformatf("0x%04x", value);
    endfunction
  endclass

  // Expected list for decode_pcap.py
  class expectation_writer;
    string path;
    int    fd;

    function bit open(string path);
      this.path = path;
      fd = $fopen(path, "w");
      if (fd == 0) begin
        $display("ERROR pcap: cannot open %s for writing", path);
        return 1'b0;
      end
      $fdisplay(fd, "frame,vid,pcp,sequence,ethertype,ptp_type,ptp_sequence");
      return 1'b1;
    endfunction

    function void add(frame_fields fields);
      if (fd != 0) $fdisplay(fd, "%s", fields.row());
    endfunction

    function void close();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // Run the tshark check and return its exit status (0 match, 1 mismatch, 2 could not run)
  function automatic int decode_status(string pcap_path, string expected_path);
    string command;
    command = $sformatf("python3 dv/top/decode_pcap.py %s %s", pcap_path, expected_path);
    $display("pcap: running %s", command);
    $fflush();
    return $system(command);
  endfunction

  // Run the tshark check and fail on any exit status but 0
  function automatic int decode_check(string pcap_path, string expected_path);
    int status;
    status = decode_status(pcap_path, expected_path);
    if (status != 0) $display("ERROR pcap: tshark check of %s failed with status %0d", pcap_path, status);
    else $display("pcap: tshark check of %s passed", pcap_path);
    return status;
  endfunction

  // One CAN record of an ingress case
  class case_record;
    int           channel;
    bit           ide;
    bit           fdf;
    bit           brs;
    bit           esi;
    bit [3:0]     dlc;
    bit [28:0]    id;
    bit [31:0]    timestamp;
    byte unsigned data[$];
  endclass

  // One frame of an ingress case and what the block must do with it
  class case_frame;
    int           number;
    string        kind;
    string        verdict;
    int           reason;
    string        interface_name;
    bit           bad;
    byte unsigned data[$];
    longint unsigned timestamp_ns;

    // Container header as the generator built it
    bit [47:0]    destination;
    int           vid;
    int           pcp;
    int           rtag_sequence;
    int           handle;
    int           record_count;
    int           record_bytes;
    bit [63:0]    container_time;
    case_record   records[$];
  endclass

  // Reads <name>.pcap and <name>.exp written by dv/tests/gen_cases.py
  class ingress_case;
    string        name;
    string        description;
    case_frame    frames[$];

    function bit load(string directory, string name);
      pcap_reader reader = new();
      byte unsigned data[$];
      longint unsigned timestamp_ns;
      int fd;
      string line;
      string word;
      int number;
      this.name = name;
      frames.delete();

      if (!reader.open({directory, "/", name, ".pcap"})) return 1'b0;
      while (reader.next(data, timestamp_ns)) begin
        case_frame frame = new();
        frame.number = frames.size() + 1;
        frame.data = data;
        frame.timestamp_ns = timestamp_ns;
        frame.kind = "";
        frames.push_back(frame);
      end
      reader.close();

      fd = $fopen({directory, "/", name, ".exp"}, "r");
      if (fd == 0) begin
        $display("ERROR case: cannot open %s/%s.exp", directory, name);
        return 1'b0;
      end
      while ($fgets(line, fd) > 0) begin
        if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
        if ($sscanf(line, "%s", word) != 1) continue;
        if (word == "case") begin
          description = line.substr(5, line.len() - 2);
        end else if (word == "frame") begin
          case_frame frame;
          string kind;
          string verdict;
          string interface_name;
          int reason;
          int bad;
          if ($sscanf(line, "frame %d %s %s %d %s %d", number, kind, verdict, reason, interface_name, bad) != 6
              || number < 1 || number > frames.size()) begin
            $display("ERROR case %s: cannot read line '%s'", name, line);
            $fclose(fd);
            return 1'b0;
          end
          frame = frames[number-1];
          frame.kind = kind;
          frame.verdict = verdict;
          frame.reason = reason;
          frame.interface_name = interface_name;
          frame.bad = bad[0];
        end else if (word == "container") begin
          case_frame frame;
          bit [47:0] destination;
          int values[7];
          bit [63:0] container_time;
          if ($sscanf(line, "container %d %h %d %d %d %d %d %d %h", number, destination, values[0], values[1],
                      values[2], values[3], values[4], values[5], container_time) != 9
              || number < 1 || number > frames.size()) begin
            $display("ERROR case %s: cannot read line '%s'", name, line);
            $fclose(fd);
            return 1'b0;
          end
          frame = frames[number-1];
          frame.destination = destination;
          frame.vid = values[0];
          frame.pcp = values[1];
          frame.rtag_sequence = values[2];
          frame.handle = values[3];
          frame.record_count = values[4];
          frame.record_bytes = values[5];
          frame.container_time = container_time;
        end else if (word == "record") begin
          case_record record = new();
          int values[7];
          bit [28:0] id;
          bit [31:0] timestamp;
          string data_text;
          if ($sscanf(line, "record %d %d %d %d %d %d %d %h %h %s", number, values[0], values[1], values[2],
                      values[3], values[4], values[5], id, timestamp, data_text) != 10
              || number < 1 || number > frames.size()) begin
            $display("ERROR case %s: cannot read line '%s'", name, line);
            $fclose(fd);
            return 1'b0;
          end
          record.channel = values[0];
          record.ide = values[1][0];
          record.fdf = values[2][0];
          record.brs = values[3][0];
          record.esi = values[4][0];
          record.dlc = 4'(values[5]);
          record.id = id;
          record.timestamp = timestamp;
          if (data_text != "-") begin
            for (int i = 0; i + 1 < data_text.len(); i += 2) begin
              record.data.push_back(byte'(data_text.substr(i, i + 1).atohex()));
            end
          end
          frames[number-1].records.push_back(record);
        end else begin
          $display("ERROR case %s: unknown line '%s'", name, line);
          $fclose(fd);
          return 1'b0;
        end
      end
      $fclose(fd);

      foreach (frames[i]) begin
        if (frames[i].kind == "") begin
          $display("ERROR case %s: frame %0d has no expectation", name, i + 1);
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction
  endclass

endpackage
