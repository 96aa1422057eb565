// Random numbers, frames, checksums and pcap files

typedef bit [79:0] abt_tb_time_t;
typedef byte unsigned abt_bytes_t[$];

localparam int unsigned TagBytes = 8;
localparam bit [31:0] TagMagic = 32'hA51BC0DE;
localparam longint unsigned ClockPs = 2778;
localparam bit [39:0] IncrementTb = 40'h02_C72B_020C;  // 2.778 ns, the testbench clock period

// Seeded xorshift generator, one per thread so that runs repeat exactly
class abt_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned n);
    longint unsigned value;
    if (n == 0) return 0;
    value = next() >> 16;
    return int'(value % longint'(n));
  endfunction

  function int range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(below(int'(hi - lo + 1)));
  endfunction

  function bit chance(int unsigned per_million);
    return below(1_000_000) < per_million;
  endfunction
endclass

// Error and measurement bookkeeping shared by every checker
class abt_log;
  static int unsigned errors;
  static int unsigned error_limit = 200;

  static function void error(string what, string expected, string seen);
    errors++;
    if (errors <= error_limit) $display("ERROR: %s expected %s seen %s", what, expected, seen);
    if (errors == error_limit) $display("ERROR: error limit reached, further errors are counted only");
  endfunction

  static function void check(bit ok, string what, string expected, string seen);
    if (!ok) error(what, expected, seen);
  endfunction

  static bit verbose;

  static function void note(string what);
    if (verbose) $display("NOTE %0t %s", $time, what);
  endfunction

  static function void figure(string name, string value);
    $display("FIGURE %s = %s", name, value);
  endfunction
endclass

// Cover points: named event counts printed at the end of a test
class abt_cover;
  static longint unsigned hits[string];

  static function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  static function string length_bin(int len);
    if (len <= 60) return "60";
    if (len <= 127) return "61_127";
    if (len <= 1514) return "128_1514";
    if (len < 9212) return "1515_9211";
    return "9212";
  endfunction

  static function void report();
    foreach (hits[name]) $display("COVER %s = %0d", name, hits[name]);
  endfunction
endclass

function automatic string abt_time_str(abt_tb_time_t t);
  return $sformatf("%0d.%05d ns", t[79:16], (longint'(t[15:0]) * 100000) >> 16);
endfunction

function automatic longint abt_time_diff_ns(abt_tb_time_t a, abt_tb_time_t b);
  bit signed [79:0] diff;
  diff = signed'(a - b);
  return longint'(diff >>> 16);
endfunction

// Signed difference a - b in units of 2^-16 ns, saturated to 64 bits
function automatic longint abt_time_diff(abt_tb_time_t a, abt_tb_time_t b);
  bit signed [79:0] diff;
  diff = signed'(a - b);
  if (diff > 80'sh0_7FFF_FFFF_FFFF_FFFF) return 64'sh7FFF_FFFF_FFFF_FFFF;
  if (diff < -80'sh0_7FFF_FFFF_FFFF_FFFF) return -64'sh7FFF_FFFF_FFFF_FFFF;
  return longint'(diff);
endfunction

function automatic abt_tb_time_t abt_ns(longint ns);
  abt_tb_time_t t;
  t = abt_tb_time_t'(ns) << 16;
  if (ns < 0) t = -(abt_tb_time_t'(-ns) << 16);
  return t;
endfunction

// CRC-16/CCITT-FALSE
function automatic bit [15:0] abt_crc16(const ref abt_bytes_t data, input int first, input int count);
  bit [15:0] crc;
  crc = 16'hFFFF;
  for (int i = first; i < first + count; i++) begin
    crc ^= {data[i], 8'h00};
    for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
  end
  return crc;
endfunction

function automatic void abt_put16(ref abt_bytes_t data, input int at, input bit [15:0] value);
  data[at] = value[15:8];
  data[at+1] = value[7:0];
endfunction

function automatic bit [15:0] abt_get16(const ref abt_bytes_t data, input int at);
  return {data[at], data[at+1]};
endfunction

function automatic bit [63:0] abt_get64(const ref abt_bytes_t data, input int at);
  bit [63:0] value;
  for (int i = 0; i < 8; i++) value = {value[55:0], data[at+i]};
  return value;
endfunction

function automatic void abt_put64(ref abt_bytes_t data, input int at, input bit [63:0] value);
  for (int i = 0; i < 8; i++) data[at+i] = value[63-8*i -: 8];
endfunction

function automatic string abt_hex(const ref abt_bytes_t data, input int first, input int count);
  string s;
  s = "";
  for (int i = first; i < first + count && i < data.size(); i++) s = {s, $sformatf("%02x", data[i])};
  return s;
endfunction

// Trailer toward the radio
class abt_trailer;
  abt_tb_time_t ingress;
  bit [15:0] seq;
  bit [11:0] stream;
  bit [3:0] version = 1;
  bit [15:0] crc;

  function void append(ref abt_bytes_t data);
    abt_bytes_t t;
    t = {};
    for (int i = 0; i < 10; i++) t.push_back(ingress[79-8*i -: 8]);
    t.push_back(seq[15:8]);
    t.push_back(seq[7:0]);
    t.push_back({stream[11:4]});
    t.push_back({stream[3:0], version});
    crc = abt_crc16(t, 0, 14);
    t.push_back(crc[15:8]);
    t.push_back(crc[7:0]);
    foreach (t[i]) data.push_back(t[i]);
  endfunction

  // Reads the last 16 bytes of data; returns 1 when the CRC matches
  function bit parse(const ref abt_bytes_t data);
    int at;
    bit [15:0] computed;
    at = data.size() - 16;
    for (int i = 0; i < 10; i++) ingress[79-8*i -: 8] = data[at+i];
    seq = abt_get16(data, at + 10);
    stream = {data[at+12], data[at+13][7:4]};
    version = data[at+13][3:0];
    crc = abt_get16(data, at + 14);
    computed = abt_crc16(data, at, 14);
    return computed == crc;
  endfunction
endclass

// One frame on a port, with what its source or sink saw
class abt_frame;
  abt_bytes_t data;
  int unsigned uid;
  bit error;
  int error_beat = -1;
  bit abort;
  abt_tb_time_t stamp;
  abt_tb_time_t first_local;
  abt_tb_time_t first_sched;
  abt_tb_time_t last_local;
  longint unsigned first_valid_cycle;
  longint unsigned first_cycle;
  longint unsigned second_cycle;
  longint unsigned last_cycle;
  longint unsigned first_ps;
  longint unsigned last_ps;
  bit startup;

  function abt_frame copy();
    abt_frame c;
    c = new();
    c.data = data;
    c.uid = uid;
    c.error = error;
    c.error_beat = error_beat;
    c.stamp = stamp;
    c.first_cycle = first_cycle;
    c.last_cycle = last_cycle;
    c.first_ps = first_ps;
    c.last_ps = last_ps;
    return c;
  endfunction

  function int len();
    return data.size();
  endfunction
endclass

// Frame tag in the last 8 bytes: magic and a 32-bit id
function automatic void abt_put_tag(ref abt_bytes_t data, input int unsigned uid);
  int at;
  if (data.size() < TagBytes) return;
  at = data.size() - TagBytes;
  for (int i = 0; i < 4; i++) data[at+i] = TagMagic[31-8*i -: 8];
  for (int i = 0; i < 4; i++) data[at+4+i] = uid[31-8*i -: 8];
endfunction

function automatic bit abt_get_tag(const ref abt_bytes_t data, input int end_at, output int unsigned uid);
  bit [31:0] magic;
  uid = 0;
  if (end_at < TagBytes || end_at > data.size()) return 0;
  for (int i = 0; i < 4; i++) magic = {magic[23:0], data[end_at-8+i]};
  for (int i = 0; i < 4; i++) uid = {uid[23:0], data[end_at-4+i]};
  return magic == TagMagic;
endfunction

// Ethernet, 802.1Q and gPTP Sync frames
class abt_frame_spec;
  bit [47:0] da = 48'h0200_0000_0001;
  bit [47:0] sa = 48'h0200_0000_00AA;
  bit vlan;
  bit [11:0] vid;
  bit [2:0] pcp;
  bit [15:0] ethertype = 16'h88B5;
  int len = 60;
  bit sync;
  bit [3:0] ptp_type;
  longint correction;
  bit [15:0] ptp_seq;
  int cut_to;
endclass

localparam int unsigned PtpBytes = 44;

function automatic abt_bytes_t abt_build_frame(abt_frame_spec spec, abt_rng rng);
  abt_bytes_t d;
  int body;
  for (int i = 0; i < 6; i++) d.push_back(spec.da[47-8*i -: 8]);
  for (int i = 0; i < 6; i++) d.push_back(spec.sa[47-8*i -: 8]);
  if (spec.vlan) begin
    d.push_back(8'h81);
    d.push_back(8'h00);
    d.push_back({spec.pcp, 1'b0, spec.vid[11:8]});
    d.push_back(spec.vid[7:0]);
  end
  if (spec.sync) begin
    d.push_back(8'h88);
    d.push_back(8'hF7);
    body = d.size();
    d.push_back({4'h1, spec.ptp_type});
    d.push_back(8'h02);
    d.push_back(8'h00);
    d.push_back(8'(PtpBytes));
    for (int i = 4; i < PtpBytes; i++) d.push_back(8'h00);
    abt_put64(d, body + 8, spec.correction);
    for (int i = 20; i < 30; i++) d[body+i] = rng.below(256);
    abt_put16(d, body + 30, spec.ptp_seq);
    d[body+33] = 8'hFD;
    for (int i = 34; i < 44; i++) d[body+i] = rng.below(256);
  end else begin
    d.push_back(spec.ethertype[15:8]);
    d.push_back(spec.ethertype[7:0]);
  end
  while (d.size() < spec.len) d.push_back(rng.below(256));
  return d;
endfunction

// Offset of the correctionField, or -1 for frames that are not a Sync
function automatic int abt_sync_offset(const ref abt_bytes_t data);
  int at;
  if (data.size() < 14) return -1;
  at = 12;
  if (data[12] == 8'h81 && data[13] == 8'h00) at = 16;
  if (data.size() < at + 2 + 34) return -1;
  if (!(data[at] == 8'h88 && data[at+1] == 8'hF7)) return -1;
  if (data[at+2][3:0] != 4'h0) return -1;
  return at + 2 + 8;
endfunction

// Classic pcap files, Ethernet link type, microsecond stamps
class abt_pcap_reader;
  int fd;
  string path;

  function bit open(string name);
    bit [31:0] magic;
    path = name;
    fd = $fopen(name, "rb");
    if (fd == 0) return 0;
    magic = read32();
    if (magic != 32'hA1B2C3D4) begin
      $fclose(fd);
      fd = 0;
      return 0;
    end
    for (int i = 0; i < 20; i++) void'($fgetc(fd));
    return 1;
  endfunction

  function bit [31:0] read32();
    bit [31:0] value;
    for (int i = 0; i < 4; i++) begin
      int c;
      c = $fgetc(fd);
      value[8*i +: 8] = c[7:0];
    end
    return value;
  endfunction

  function bit next(output abt_bytes_t data);
    int c;
    bit [31:0] length;
    data = {};
    if (fd == 0) return 0;
    c = $fgetc(fd);
    if (c < 0) return 0;
    void'($ungetc(c, fd));
    void'(read32());
    void'(read32());
    length = read32();
    void'(read32());
    for (int i = 0; i < int'(length); i++) begin
      c = $fgetc(fd);
      if (c < 0) return 0;
      data.push_back(c[7:0]);
    end
    return 1;
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass

class abt_pcap_writer;
  int fd;
  int unsigned count;

  function bit open(string name);
    fd = $fopen(name, "wb");
    if (fd == 0) return 0;
    write32(32'hA1B2C3D4);
    write32(32'h0004_0002);
    write32(0);
    write32(0);
    write32(65535);
    write32(1);
    return 1;
  endfunction

  function void write32(bit [31:0] value);
    for (int i = 0; i < 4; i++) $fwrite(fd, "%c", value[8*i +: 8]);
  endfunction

  function void write(const ref abt_bytes_t data, input longint unsigned time_ns);
    write32(32'(time_ns / 1_000_000_000));
    write32(32'((time_ns / 1000) % 1_000_000));
    write32(data.size());
    write32(data.size());
    foreach (data[i]) $fwrite(fd, "%c", data[i]);
    count++;
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass
