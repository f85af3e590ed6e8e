// lane_vec_reader: reads one vector file (records "case" .. "end", '#' comment lines).
class lane_vec_reader;
  static function void hex_bytes(string s, ref byte unsigned b[]);
    b = new[s.len() / 2];
    for (int i = 0; i < b.size(); i++) b[i] = byte'(s.substr(2 * i, 2 * i + 1).atohex());
  endfunction

  // Returns the cases of the file; fails the test when the file cannot be read.
  static function void load(string path, ref lane_case cases[$]);
    int fd;
    string tok;
    string line;
    lane_case c;
    int n;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "IDN-TEST FAIL lane cannot open %s", path);
    while ($fscanf(
        fd, "%s", tok
    ) == 1) begin
      if (tok.len() > 0 && tok[0] == "#") begin
        void'($fgets(line, fd));
      end else if (tok == "case") begin
        c = new();
        n = $fscanf(fd, " %d t %d nerr %d", c.id, c.t, c.nerr);
      end else if (tok == "atag") begin
        n = $fscanf(fd, " %h", c.atag);
      end else if (tok == "area") begin
        n = $fscanf(fd, " %s", line);
        hex_bytes(line, c.area);
      end else if (tok == "rx") begin
        n = $fscanf(fd, " %s", line);
        hex_bytes(line, c.rx);
      end else if (tok == "syn") begin
        c.syn = new[2 * c.t];
        foreach (c.syn[i]) n = $fscanf(fd, " %h", c.syn[i]);
      end else if (tok == "gal") begin
        n = $fscanf(fd, " %s %d", c.gal, n);
      end else if (tok == "end") begin
        cases.push_back(c);
      end
      // errpos and loc values are read as plain tokens and skipped
    end
    $fclose(fd);
    if (cases.size() == 0) $fatal(1, "IDN-TEST FAIL lane no cases in %s", path);
  endfunction
endclass
