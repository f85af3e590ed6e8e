// idn_tb_bch_vec: one record of the galois BCH vector files and their reader.
class idn_tb_bch_case;
  int unsigned id;
  int unsigned t;
  int unsigned nerr;
  int unsigned atag;
  int unsigned errpos [ $];
  int unsigned syn    [];
  int unsigned loc    [];
  bit          gal_ok;
endclass

class idn_tb_bch_vec;
  idn_tb_bch_case cases[$];

  // Returns 0 when the file cannot be read or is malformed.
  function bit load(string path);
    int fd;
    int r;
    string tok;
    string line;
    idn_tb_bch_case c;
    int unsigned v;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while (!$feof(
        fd
    )) begin
      r = $fscanf(fd, "%s", tok);
      if (r != 1) break;
      if (tok.substr(0, 0) == "#") begin
        r = $fgets(line, fd);
      end else if (tok == "case") begin
        c = new();
        r = $fscanf(fd, "%d t %d nerr %d", c.id, c.t, c.nerr);
        if (r != 3) return 0;
      end else if (tok == "atag") begin
        r = $fscanf(fd, "%h", c.atag);
      end else if (tok == "area" || tok == "rx") begin
        r = $fscanf(fd, "%s", line);
      end else if (tok == "errpos") begin
        for (int unsigned k = 0; k < c.nerr; k++) begin
          r = $fscanf(fd, "%d", v);
          c.errpos.push_back(v);
        end
      end else if (tok == "syn") begin
        c.syn = new[2 * c.t];
        foreach (c.syn[i]) r = $fscanf(fd, "%h", c.syn[i]);
      end else if (tok == "loc") begin
        if (c.nerr <= c.t) begin
          c.loc = new[c.nerr + 1];
          foreach (c.loc[i]) r = $fscanf(fd, "%h", c.loc[i]);
        end
      end else if (tok == "gal") begin
        r = $fscanf(fd, "%s %d", line, v);
        c.gal_ok = (line == "ok");
      end else if (tok == "end") begin
        cases.push_back(c);
      end else begin
        return 0;
      end
    end
    $fclose(fd);
    return cases.size() > 0;
  endfunction
endclass
