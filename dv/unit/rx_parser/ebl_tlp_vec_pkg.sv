// ============================================================================
// ebl_tlp_vec_pkg.sv : reader of the TLP header vectors
// ============================================================================

package ebl_tlp_vec_pkg;

  import ebl_pkg::*;

  // ==========================================================================
  // One vector line
  // ==========================================================================

  typedef struct {
    string                   label;
    logic [FMT_W-1:0]        fmt;
    logic [TYPE_W-1:0]       pkt_type;
    logic [TC_W-1:0]         tc;
    logic [ATTR_W-1:0]       attr;
    logic                    ep;
    logic                    td;
    logic [LEN_W-1:0]        length;
    logic [RID_W-1:0]        requester;
    logic [TAG_W-1:0]        tag;
    logic [BE_W-1:0]         first_be;
    logic [BE_W-1:0]         last_be;
    logic [63:0]             addr;
    logic [RID_W-1:0]        completer;
    logic [CPL_STATUS_W-1:0] status;
    logic [BC_W-1:0]         byte_count;
    logic [LA_W-1:0]         lower_addr;
    logic [HDR_W-1:0]        header;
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
    tlp_vector_t vector;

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
      items = $sscanf(text, "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", vector.label,
                      vector.fmt, vector.pkt_type, vector.tc, vector.attr, vector.ep, vector.td,
                      vector.length, vector.requester, vector.tag, vector.first_be,
                      vector.last_be, vector.addr, vector.completer, vector.status,
                      vector.byte_count, vector.lower_addr, vector.header);
      if (items != 18) begin
        reason = $sformatf("%s line %0d has %0d fields, expected 18", path, line_number, items);
        $fclose(fd);
        return -1;
      end
      list.push_back(vector);
    end
    $fclose(fd);
    return list.size();
  endfunction

  // ==========================================================================
  // Field helpers
  // ==========================================================================

  function automatic bit is_completion(input tlp_vector_t vector);
    return vector.pkt_type == 5'b01010;
  endfunction

  function automatic bit has_data(input tlp_vector_t vector);
    return vector.fmt[1];
  endfunction

  function automatic int payload_dws(input tlp_vector_t vector);
    if (!vector.fmt[1]) begin
      return 0;
    end
    return (vector.length == '0) ? 1 << LEN_W : int'(vector.length);
  endfunction

endpackage
