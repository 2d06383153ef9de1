// ============================================================================
// acl_cases.svh: reader for the directed case files
// ============================================================================

class acl_case_line;
  string file;
  int    number;
  string words  [$];

  function string where();
    return $sformatf("%s:%0d", file, number);
  endfunction

  function int count();
    return words.size();
  endfunction

  function string word(int i);
    return (i < words.size()) ? words[i] : "";
  endfunction

  function int dec(int i);
    return word(i).atoi();
  endfunction

  // hexadecimal without a prefix, underscores allowed
  function bit [127:0] hex(int i);
    string s = word(i);
    bit [127:0] value = '0;
    for (int k = 0; k < s.len(); k++) begin
      byte c = s.getc(k);
      if (c == "_") continue;
      value = value << 4;
      if (c >= "0" && c <= "9") value[3:0] = 4'(int'(c) - 48);
      else if (c >= "a" && c <= "f") value[3:0] = 4'(int'(c) - 87);
      else if (c >= "A" && c <= "F") value[3:0] = 4'(int'(c) - 55);
    end
    return value;
  endfunction

  function bit any(int i);
    return word(i) == "*";
  endfunction
endclass

class acl_cases;

  // Tests run in build/sim/<config>/<test>/, four levels below the
  // repository root, unless +cases= names the folder.
  static function int open(string name, output string path);
    string dirs[$];
    string dir;
    int fd = 0;
    if ($value$plusargs("cases=%s", dir)) dirs.push_back(dir);
    dirs.push_back("dv/tests/cases");
    dirs.push_back("../../../../dv/tests/cases");
    foreach (dirs[i]) begin
      path = {dirs[i], "/", name};
      fd   = $fopen(path, "r");
      if (fd != 0) break;
    end
    return fd;
  endfunction

  // reads a case file into lines of words, comments and blank lines dropped
  static function bit read(string name, ref acl_case_line lines[$]);
    string path;
    string text;
    int fd;
    int number = 0;
    lines.delete();
    fd = open(name, path);
    if (fd == 0) begin
      $display("ERROR: case file %s not found", name);
      return 0;
    end
    while ($fgets(
        text, fd
    ) != 0) begin
      acl_case_line line = new();
      string word = "";
      number++;
      line.file   = name;
      line.number = number;
      for (int k = 0; k <= text.len(); k++) begin
        byte c = (k < text.len()) ? text.getc(k) : " ";
        if (c == "#") break;
        if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
          if (word.len() > 0) line.words.push_back(word);
          word = "";
        end else word = {word, string'(c)};
      end
      if (word.len() > 0) line.words.push_back(word);
      if (line.words.size() > 0) lines.push_back(line);
    end
    $fclose(fd);
    return 1;
  endfunction

endclass
