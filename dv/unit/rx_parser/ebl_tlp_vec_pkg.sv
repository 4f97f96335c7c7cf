// ============================================================================
// ebl_tlp_vec_pkg.sv : reader of the TLP header vectors
// ============================================================================

package ebl_tlp_vec_pkg;

  // ==========================================================================
  // One vector line
  // ==========================================================================

  typedef struct {
    string        label;
    logic [2:0]   fmt;
    logic [4:0]   pkt_type;
    logic [2:0]   tc;
    logic [2:0]   attr;
    logic         ep;
    logic         td;
    logic [9:0]   length;
    logic [15:0]  requester;
    logic [9:0]   tag;
    logic [3:0]   first_be;
    logic [3:0]   last_be;
    logic [63:0]  addr;
    logic [15:0]  completer;
    logic [2:0]   status;
    logic [11:0]  byte_count;
    logic [6:0]   lower_addr;
    logic [127:0] header;
  } tlp_vector_t;

  localparam string DEFAULT_PATH = "dv/tests/cases/tlp_vectors.txt";

  // ==========================================================================
  // File reader
  // ==========================================================================

  // Returns the number of vectors, or -1 with a reason when the file cannot
  // be opened or holds a line that does not parse.
  function automatic int read_vectors(input string path, ref tlp_vector_t list[$],
                                      output string reason);
    int          fd;
    int          line_number;
    int          items;
    string       text;
    tlp_vector_t v;

    list.delete();
    reason = "";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      reason = $sformatf("cannot open %s", path);
      return -1;
    end

    line_number = 0;
    while ($fgets(text, fd) != 0) begin
      line_number++;
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n" || text[0] == "\r") begin
        continue;
      end
      items = $sscanf(text, "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", v.label,
                      v.fmt, v.pkt_type, v.tc, v.attr, v.ep, v.td, v.length, v.requester, v.tag,
                      v.first_be, v.last_be, v.addr, v.completer, v.status, v.byte_count,
                      v.lower_addr, v.header);
      if (items != 18) begin
        reason = $sformatf("%s line %0d has %0d fields, expected 18", path, line_number, items);
        $fclose(fd);
        return -1;
      end
      list.push_back(v);
    end
    $fclose(fd);
    return list.size();
  endfunction

  // ==========================================================================
  // Field helpers
  // ==========================================================================

  function automatic bit is_completion(input tlp_vector_t v);
    return v.pkt_type == 5'b01010;
  endfunction

  function automatic bit has_data(input tlp_vector_t v);
    return v.fmt[1];
  endfunction

  function automatic int payload_dws(input tlp_vector_t v);
    if (!v.fmt[1]) begin
      return 0;
    end
    return (v.length == '0) ? 1024 : int'(v.length);
  endfunction

endpackage
