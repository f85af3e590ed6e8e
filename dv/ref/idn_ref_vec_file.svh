// idn_ref_vec_file: reader of the galois vector files dv/tests/cases/bch_m<m>_s<S>_t<t>.txt.
// Record lines: "case <id> t <t> nerr <k>", "atag <hex>", "area <hex bytes>",
// "errpos <decimals>", "rx <hex bytes>", "syn <hex values>", "loc <hex values>",
// "gal <ok|fail> <n>", "end". Lines starting with '#' are comments. A malformed record or
// a missing file is fatal (a check that cannot run fails).
class idn_ref_vec_file;
  static function string path(string dir, int unsigned m, int unsigned s, int unsigned t);
    return $sformatf("%s/bch_m%0d_s%0d_t%0d.txt", dir, m, s, t);
  endfunction

  static function void split(string line, output string tok[$]);
    string cur;
    tok.delete();
    cur = "";
    for (int i = 0; i < line.len(); i++) begin
      byte ch;
      ch = line.getc(i);
      if (ch == " " || ch == "\t" || ch == "\n" || ch == "\r") begin
        if (cur.len() > 0) tok.push_back(cur);
        cur = "";
      end else begin
        cur = {cur, string'(ch)};
      end
    end
    if (cur.len() > 0) tok.push_back(cur);
  endfunction

  static function int unsigned hex_nibble(byte ch, string where);
    if (ch >= "0" && ch <= "9") return ch - "0";
    if (ch >= "a" && ch <= "f") return ch - "a" + 10;
    if (ch >= "A" && ch <= "F") return ch - "A" + 10;
    $fatal(1, "idn_ref_vec_file: bad hex digit in %s", where);
    return 0;
  endfunction

  static function void hex_bytes(string s, output byte unsigned b[], input string where);
    if (s.len() % 2 != 0) $fatal(1, "idn_ref_vec_file: odd hex length in %s", where);
    b = new[s.len() / 2];
    foreach (b[q])
    b[q] = 8'(hex_nibble(s.getc(2 * q), where) * 16 + hex_nibble(s.getc(2 * q + 1), where));
  endfunction

  static function int unsigned hex_int(string s, string where);
    int unsigned v;
    v = 0;
    for (int i = 0; i < s.len(); i++) v = v * 16 + hex_nibble(s.getc(i), where);
    return v;
  endfunction

  // Reads every record of a file; fatal when the file is missing or holds no record.
  static function void read(string fname, output idn_ref_case cases[$]);
    int fd;
    string line;
    string tok[$];
    idn_ref_case c;
    cases.delete();
    fd = $fopen(fname, "r");
    if (fd == 0) $fatal(1, "idn_ref_vec_file: cannot open %s", fname);
    c = null;
    while ($fgets(
        line, fd
    ) > 0) begin
      split(line, tok);
      if (tok.size() == 0 || tok[0].getc(0) == "#") continue;
      if (tok[0] == "case") begin
        if (tok.size() != 6) $fatal(1, "idn_ref_vec_file: bad case line in %s", fname);
        c = new();
        c.id = tok[1].atoi();
        c.t = tok[3].atoi();
        c.nerr = tok[5].atoi();
      end else if (c == null) begin
        $fatal(1, "idn_ref_vec_file: field outside a record in %s", fname);
      end else if (tok[0] == "atag") begin
        c.atag = hex_int(tok[1], fname);
      end else if (tok[0] == "area") begin
        hex_bytes(tok[1], c.area, fname);
      end else if (tok[0] == "rx") begin
        hex_bytes(tok[1], c.rx, fname);
      end else if (tok[0] == "errpos") begin
        for (int i = 1; i < tok.size(); i++) c.errpos.push_back(tok[i].atoi());
      end else if (tok[0] == "syn") begin
        for (int i = 1; i < tok.size(); i++) c.syn.push_back(hex_int(tok[i], fname));
      end else if (tok[0] == "loc") begin
        for (int i = 1; i < tok.size(); i++) c.loc.push_back(hex_int(tok[i], fname));
      end else if (tok[0] == "gal") begin
        c.gal_ok = (tok[1] == "ok");
        c.gal_n  = tok[2].atoi();
      end else if (tok[0] == "end") begin
        if (c.area.size() == 0 || c.rx.size() != c.area.size() || c.errpos.size() != c.nerr)
          $fatal(1, "idn_ref_vec_file: incomplete record %0d in %s", c.id, fname);
        cases.push_back(c);
        c = null;
      end else begin
        $fatal(1, "idn_ref_vec_file: unknown field %s in %s", tok[0], fname);
      end
    end
    $fclose(fd);
    if (cases.size() == 0) $fatal(1, "idn_ref_vec_file: no record in %s", fname);
  endfunction
endclass
