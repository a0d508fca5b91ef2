class alk_frame;
  int unsigned id;
  int src;
  int send_seq;
  byte unsigned data[];

  // header as built
  bit [47:0] da;
  bit [47:0] sa;
  int ntags;
  bit [15:0] outer_tpid;
  bit [11:0] vid;
  bit [2:0] pcp;
  bit dei;
  bit [15:0] etype;
  bit ptp;
  bit ptp_ipv4;
  bit [3:0] msgtype;
  bit [15:0] seqid;

  // MAC sideband
  bit mac_error;
  bit express;

  // ingress record
  bit sent;
  bit aborted;
  int delivered;
  realtime start_time;
  realtime end_time;
  realtime start_ptp;

  static int unsigned next_id = 1;
  static bit [31:0] crc_table[256];
  static bit crc_ready = 0;

  localparam bit [15:0] TAG_MAGIC = 16'hA1C5;
  localparam int TAG_BYTES = 8;

  function new();
    id = next_id;
    next_id++;
    outer_tpid = 16'h8100;
    etype = 16'h0800;
  endfunction

  static function void make_crc_table();
    bit [31:0] c;
    for (int n = 0; n < 256; n++) begin
      c = n;
      for (int k = 0; k < 8; k++) c = c[0] ? (32'hEDB88320 ^ (c >> 1)) : (c >> 1);
      crc_table[n] = c;
    end
    crc_ready = 1;
  endfunction

  static function bit [31:0] crc32(const ref byte unsigned bytes[], input int count);
    bit [31:0] c;
    if (!crc_ready) make_crc_table();
    c = 32'hFFFFFFFF;
    for (int i = 0; i < count; i++) c = crc_table[(c^bytes[i])&8'hFF] ^ (c >> 8);
    return ~c;
  endfunction

  function int header_bytes();
    return 14 + 4 * ntags;
  endfunction

  // Fills data[] from the header fields. The sequence tag sits just ahead of the FCS, so it
  // survives in every frame long enough to be forwarded.
  function void build(int len);
    int pos;
    bit [31:0] fcs;
    data = new[len];
    for (int i = 0; i < len; i++) data[i] = $urandom;
    pos = 0;
    for (int i = 0; i < 6; i++) data[pos++] = da[47-8*i-:8];
    for (int i = 0; i < 6; i++) data[pos++] = sa[47-8*i-:8];
    if (ntags > 0) begin
      put16(pos, outer_tpid);
      put16(pos + 2, {pcp, dei, vid});
      pos += 4;
    end
    if (ntags > 1) begin
      put16(pos, 16'h8100);
      put16(pos + 2, {3'd0, 1'b0, 12'd100});
      pos += 4;
    end
    put16(pos, (ptp && !ptp_ipv4) ? 16'h88F7 : (ptp ? 16'h0800 : etype));
    pos += 2;

    // IPv4 with IHL 5 and UDP to the event port ahead of the PTP header
    if (ptp && ptp_ipv4) begin
      data[pos]   = 8'h45;
      data[pos+1] = 8'h00;
      put16(pos + 2, 16'(len - pos - 4));
      put16(pos + 4, 16'h0000);
      put16(pos + 6, 16'h0000);
      data[pos+8] = 8'h40;
      data[pos+9] = 8'd17;
      put16(pos + 10, 16'h0000);
      put16(pos + 12, 16'hC0A8);
      put16(pos + 14, 16'h0001);
      put16(pos + 16, 16'hE000);
      put16(pos + 18, 16'h0181);
      put16(pos + 20, 16'd319);
      put16(pos + 22, 16'd319);
      put16(pos + 24, 16'(len - pos - 24));
      put16(pos + 26, 16'h0000);
      pos += 28;
    end
    if (ptp) begin
      data[pos]   = {4'h0, msgtype};
      data[pos+1] = 8'h02;
      put16(pos + 2, 16'd44);
      for (int i = 4; i < 30; i++) data[pos+i] = 8'h00;
      put16(pos + 30, seqid);
    end
    if (len >= TAG_BYTES + 4) begin
      pos = len - 4 - TAG_BYTES;
      put16(pos, TAG_MAGIC);
      data[pos+2] = id[31:24];
      data[pos+3] = id[23:16];
      data[pos+4] = id[15:8];
      data[pos+5] = id[7:0];
      data[pos+6] = src[7:0];
      data[pos+7] = ~(id[7:0] ^ id[15:8] ^ id[23:16] ^ id[31:24]);
    end
    if (len >= 4) begin
      fcs = crc32(data, len - 4);
      for (int i = 0; i < 4; i++) data[len-4+i] = fcs[8*i+:8];
    end
  endfunction

  function void put16(int pos, bit [15:0] value);
    if (pos + 1 < data.size()) begin
      data[pos]   = value[15:8];
      data[pos+1] = value[7:0];
    end
  endfunction

  function int len();
    return data.size();
  endfunction

  // Returns the id carried in a captured frame, or 0 when no valid tag is found.
  static function int unsigned tag_of(const ref byte unsigned bytes[]);
    int pos;
    bit [31:0] value;
    bit [7:0] check;
    if (bytes.size() < TAG_BYTES + 4) return 0;
    pos = bytes.size() - 4 - TAG_BYTES;
    if ({bytes[pos], bytes[pos+1]} != TAG_MAGIC) return 0;
    value = {bytes[pos+2], bytes[pos+3], bytes[pos+4], bytes[pos+5]};
    check = ~(value[7:0] ^ value[15:8] ^ value[23:16] ^ value[31:24]);
    if (bytes[pos+7] != check) return 0;
    return value;
  endfunction

  function string describe();
    return $sformatf(
        "frame %0d port %0d len %0d da %012h sa %012h vid %0d pcp %0d tags %0d%s%s",
        id,
        src,
        data.size(),
        da,
        sa,
        vid,
        pcp,
        ntags,
        mac_error ? " err" : "",
        ptp ? " ptp" : ""
    );
  endfunction
endclass
