// Top-level test vectors

package pgh_vector_pkg;
  import pgh_pkg::*;
  import pgh_die_pkg::*;

  localparam int NumPartitionWords = 16;

  typedef struct {
    int partition;
    int index;
    address_t destination;
    logic [31:0] dword1;
    logic [31:0] dword2;
    bit bus_error;
    int status;
    int step;
    int iterations;
    int ldpc;
    int bch;
    int refresh;
    bit has_sector;
    logic [AxiDataWidth-1:0] sector[SectorBeats];
  } expected_t;

  typedef struct {
    int channel;
    nand_address_t address;
    logic kind;
    offset_t offset;
    codeword_t reads[3];
  } read_case_t;

  typedef struct {
    int partition;
    int channel;
    int die;
    int block;
    int reasons;
  } refresh_t;

  typedef struct {
    int partition;
    int after;
    bit refused;
    logic [31:0] words[NumPartitionWords];
  } change_t;

  // Record of a read that a channel fault ends, one per channel read of a descriptor
  typedef struct {
    int status;
    int step;
    int iterations;
    int ldpc;
    int bch;
    int refresh;
  } fault_record_t;

  typedef struct {
    int channel;
    int partition;
    int after;
    int beats;
  } stray_t;

  localparam int MaxReadsPerDescriptor = 16;

  string scenario_name;
  int slack_cycles;
  bit partition_used[NumPartitions];
  logic [31:0] partition_words[NumPartitions][NumPartitionWords];
  expected_t descriptors[$];
  read_case_t read_cases[$];
  change_t settings_changes[$];
  refresh_t host_refresh[$];
  fault_record_t fault_records[int];
  stray_t strays[$];
  bit engine_given[NumPartitions];
  longint engine_expected[NumPartitions];
  int format_errors;

  function automatic void format_error(input string text);
    format_errors++;
    $display("vector file: %s", text);
  endfunction

  function automatic nand_address_t scan_address(input int fd, output int channel);
    int die;
    int block;
    int page;
    int codeword;
    nand_address_t address;
    if ($fscanf(fd, "%d %d %d %d %d", channel, die, block, page, codeword) != 5)
      format_error("bad NAND address");
    address.die = DieWidth'(die);
    address.block = BlockWidth'(block);
    address.page = PageWidth'(page);
    address.codeword = CodewordIndexWidth'(codeword);
    return address;
  endfunction

  function automatic codeword_t scan_codeword(input int fd);
    codeword_t bits;
    logic [Circulant-1:0] column;
    for (int c = 0; c < NumColumns; c++) begin
      if ($fscanf(fd, "%h", column) != 1) format_error("short codeword");
      bits[c*Circulant+:Circulant] = column;
    end
    return bits;
  endfunction

  // Load one vector file into the die model and the expectation lists
  function automatic int load(input string path);
    int fd;
    string keyword;
    int channel;
    int die;
    int value[4];
    nand_address_t address;
    expected_t item;
    read_case_t read_item;
    change_t change;
    refresh_t refresh;
    fault_record_t outcome;
    stray_t stray;
    string marker;

    descriptors.delete();
    read_cases.delete();
    settings_changes.delete();
    host_refresh.delete();
    fault_records.delete();
    strays.delete();
    foreach (engine_given[p]) engine_given[p] = 1'b0;
    clear_pages();
    set_default_dies();
    format_errors = 0;
    foreach (partition_used[p]) partition_used[p] = 1'b0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("vector file: cannot open %s", path);
      return 0;
    end

    while ($fscanf(
        fd, "%s", keyword
    ) == 1) begin
      if (keyword == "end") break;
      case (keyword)
        "scenario": void'($fscanf(fd, "%s %d", scenario_name, slack_cycles));
        "die": begin
          void'($fscanf(fd, "%d %d %d %d", channel, die, value[0], value[1]));
          die_drift[channel][die]  = value[0];
          die_spread[channel][die] = value[1];
        end
        "partition": begin
          void'($fscanf(fd, "%d", value[0]));
          partition_used[value[0]] = 1'b1;
          for (int w = 0; w < NumPartitionWords; w++)
          void'($fscanf(fd, "%h", partition_words[value[0]][w]));
        end
        "change": begin
          if ($fscanf(fd, "%d %d %d", change.partition, change.after, value[0]) != 3)
            format_error("bad change line");
          change.refused = value[0] != 0;
          for (int w = 0; w < NumPartitionWords; w++)
          if ($fscanf(fd, "%h", change.words[w]) != 1) format_error("short change line");
          settings_changes.push_back(change);
        end
        "page": begin
          address = scan_address(fd, channel);
          page_image[address_word(channel, address)] = scan_codeword(fd);
        end
        "fault": begin
          address = scan_address(fd, channel);
          void'($fscanf(fd, "%d", value[0]));
          fault_kind[address_word(channel, address)] = value[0];
        end
        "softfault": begin
          address = scan_address(fd, channel);
          if ($fscanf(fd, "%d %d", value[0], value[1]) != 2) format_error("bad softfault line");
          fault_kind[address_word(channel, address)] = value[0];
          fault_transfer[address_word(channel, address)] = value[1];
        end
        "engine": begin
          if ($fscanf(fd, "%d", value[0]) != 1 || value[0] < 0 || value[0] >= NumPartitions)
            format_error("bad engine line");
          else if ($fscanf(fd, "%d", engine_expected[value[0]]) != 1)
            format_error("bad engine line");
          else engine_given[value[0]] = 1'b1;
        end
        "hostrefresh": begin
          if ($fscanf(fd, "%d %d %d %d %d", refresh.partition, refresh.channel, refresh.die,
                      refresh.block, refresh.reasons) != 5)
            format_error("bad hostrefresh line");
          host_refresh.push_back(refresh);
        end
        "descriptor": begin
          if ($fscanf(
                  fd,
                  "%d %d %h %h %h %d",
                  item.partition,
                  item.index,
                  item.destination,
                  item.dword1,
                  item.dword2,
                  value[0]
              ) != 6)
            format_error("bad descriptor line");
          item.bus_error  = value[0] != 0;
          item.has_sector = 1'b0;
          descriptors.push_back(item);
        end
        "expect": begin
          item = descriptors[$];
          if ($fscanf(
                  fd,
                  "%d %d %d %d %d %d",
                  item.status,
                  item.step,
                  item.iterations,
                  item.ldpc,
                  item.bch,
                  item.refresh
              ) != 6)
            format_error("bad expect line");
          descriptors[$] = item;
        end
        "sector": begin
          item = descriptors[$];
          void'($fscanf(fd, "%s", marker));
          item.has_sector = marker != "none";
          if (item.has_sector) begin
            if ($sscanf(marker, "%h", item.sector[0]) != 1) format_error("bad sector");
            for (int m = 1; m < SectorBeats; m++)
            if ($fscanf(fd, "%h", item.sector[m]) != 1) format_error("short sector");
          end
          descriptors[$] = item;
        end
        "chanfail": begin
          if ($fscanf(fd, "%d %d %d %d %d %d %d", value[0], outcome.status, outcome.step,
                      outcome.iterations, outcome.ldpc, outcome.bch, outcome.refresh) != 7
              || value[0] < 0 || value[0] >= MaxReadsPerDescriptor || descriptors.size() == 0)
            format_error("bad chanfail line");
          else fault_records[MaxReadsPerDescriptor*(descriptors.size()-1)+value[0]] = outcome;
        end
        "stray": begin
          if ($fscanf(fd, "%d %d %d %d", stray.channel, stray.partition, stray.after, stray.beats)
              != 4)
            format_error("bad stray line");
          strays.push_back(stray);
        end
        "read": begin
          read_item.address = scan_address(fd, read_item.channel);
          void'($fscanf(fd, "%d %d", value[0], value[1]));
          read_item.kind   = value[0][0];
          read_item.offset = OffsetWidth'(value[1]);
          for (int r = 0; r < (read_item.kind ? 3 : 1); r++) read_item.reads[r] = scan_codeword(fd);
          read_cases.push_back(read_item);
        end
        default: format_error($sformatf("unknown keyword %s", keyword));
      endcase
    end
    $fclose(fd);
    if (keyword != "end") format_error("missing end line");
    $display("vector file %s: scenario %s, %0d descriptors, %0d pages, %0d reads", path,
             scenario_name, descriptors.size(), page_image.size(), read_cases.size());
    return format_errors == 0;
  endfunction

endpackage
