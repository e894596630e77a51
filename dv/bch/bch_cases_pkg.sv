// BCH test case reader

package bch_cases_pkg;

  import pgh_pkg::*;

  typedef struct {
    int index;
    bit raw;
    int context_id;
    int status;
    int count;
    int degree;
    logic [UnloadWidth-1:0] beats[UnloadBeats];
    logic [AxiDataWidth-1:0] sector[SectorBeats];
  } bch_case_t;

  bch_case_t cases[$];

  // Read every case of a vector file, returning the number of bad lines
  function automatic int load_cases(input string path);
    int fd;
    int errors;
    int line_number;
    int fields;
    int beat;
    int word;
    bit open_case;
    string line;
    string tag;
    bch_case_t current;
    logic [UnloadWidth-1:0] beat_value;
    logic [AxiDataWidth-1:0] word_value;

    errors = 0;
    line_number = 0;
    open_case = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      return 1;
    end

    while ($fgets(
        line, fd
    ) != 0) begin
      line_number++;
      if (line.len() > 0 && line[line.len()-1] == "\n") begin
        line = line.substr(0, line.len() - 2);
      end
      if (line.len() == 0 || line[0] == "#" || (line.len() > 1 && line.substr(0, 1) == "//")) begin
        continue;
      end
      fields = $sscanf(line, "%s", tag);
      if (tag == "case" && !open_case) begin
        int raw_value;
        fields = $sscanf(
            line,
            "case %d %d %d %d %d",
            current.index,
            raw_value,
            current.context_id,
            current.status,
            current.count
        );
        if (fields != 5) begin
          $display("ERROR: %s:%0d: bad case line", path, line_number);
          errors++;
        end
        current.raw = raw_value[0];
        current.degree = -1;
        beat = 0;
        word = 0;
        open_case = 1'b1;
      end else if (tag == "degree" && open_case) begin
        fields = $sscanf(line, "degree %d", current.degree);
        if (fields != 1) begin
          $display("ERROR: %s:%0d: bad degree line", path, line_number);
          errors++;
        end
      end else if (tag == "i" && open_case) begin
        fields = $sscanf(line, "i %h", beat_value);
        if (fields != 1 || beat >= UnloadBeats) begin
          $display("ERROR: %s:%0d: bad input beat", path, line_number);
          errors++;
        end else begin
          current.beats[beat] = beat_value;
          beat++;
        end
      end else if (tag == "o" && open_case) begin
        fields = $sscanf(line, "o %h", word_value);
        if (fields != 1 || word >= SectorBeats) begin
          $display("ERROR: %s:%0d: bad output beat", path, line_number);
          errors++;
        end else begin
          current.sector[word] = word_value;
          word++;
        end
      end else if (tag == "end" && open_case) begin
        if (beat != UnloadBeats ||
            word != ((current.status == 0 || current.status == 2) ? SectorBeats : 0) ||
            current.status < 0 || current.status > 2) begin
          $display("ERROR: %s:%0d: case %0d has %0d input and %0d output beats", path, line_number,
                   current.index, beat, word);
          errors++;
        end
        cases.push_back(current);
        open_case = 1'b0;
      end else begin
        $display("ERROR: %s:%0d: unexpected line '%s'", path, line_number, line);
        errors++;
      end
    end
    $fclose(fd);
    if (open_case) begin
      $display("ERROR: %s: last case has no end line", path);
      errors++;
    end
    if (cases.size() == 0) begin
      $display("ERROR: %s: no cases", path);
      errors++;
    end
    return errors;
  endfunction

endpackage
