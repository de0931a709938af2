package tb_cellbuf_pkg;

  import sht_pkg::CELL_DATA_W;
  import sht_pkg::cell_id_t;
  import sht_pkg::pair_t;

  typedef logic [CELL_DATA_W-1:0] cell_data_t;

  // cell contents and references
  class cellbuf_model;
    int unsigned banks;
    int unsigned rows;
    cell_data_t data[int];
    int refs[int];
    int errors;

    function new(int unsigned banks, int unsigned rows);
      this.banks = banks;
      this.rows = rows;
      errors = 0;
    endfunction

    function void error(string text);
      errors++;
      $error("model: %s", text);
    endfunction

    function void reset();
      data.delete();
      refs.delete();
    endfunction

    function bit in_range(cell_id_t cell_id);
      return (int'(cell_id.bank) < banks) && (int'(cell_id.row) < rows);
    endfunction

    function int owned();
      return refs.num();
    endfunction

    function int free_cells();
      return banks * rows - refs.num();
    endfunction

    function bit is_owned(cell_id_t cell_id);
      return refs.exists(int'(cell_id));
    endfunction

    function void allocate(cell_id_t cell_id, int count, cell_data_t value, string who);
      if (!in_range(cell_id)) begin
        error($sformatf("%s got cell %h outside the buffer", who, cell_id));
      end else if (refs.exists(int'(cell_id))) begin
        error($sformatf(
              "%s got cell %h that is still owned (%0d refs)", who, cell_id, refs[int'(cell_id)]));
      end
      refs[int'(cell_id)] = count;
      data[int'(cell_id)] = value;
    endfunction

    function cell_data_t contents(cell_id_t cell_id);
      if (!data.exists(int'(cell_id))) begin
        error($sformatf("read of cell %h that holds nothing", cell_id));
        return '0;
      end
      return data[int'(cell_id)];
    endfunction

    // one reference dropped by a read, the last one freeing the cell
    function int drop(cell_id_t cell_id);
      if (!refs.exists(int'(cell_id))) begin
        error($sformatf("read of free cell %h", cell_id));
        return 0;
      end
      refs[int'(cell_id)]--;
      if (refs[int'(cell_id)] == 0) begin
        refs.delete(int'(cell_id));
        data.delete(int'(cell_id));
        return 1;
      end
      return 0;
    endfunction

    function int refs_of(cell_id_t cell_id);
      return refs.exists(int'(cell_id)) ? refs[int'(cell_id)] : 0;
    endfunction
  endclass

  typedef class walker;

  // one packet in the buffer, its pairs in chain order
  class packet;
    int id;
    bit refill;
    int refs;
    logic [6:0] last_bytes;
    pair_t pairs[$];
    bit done;
    longint ready_cycle;
    walker copies[$];
    int links_left;

    function new(int id, bit refill, int refs);
      this.id = id;
      this.refill = refill;
      this.refs = refs;
      done = 0;
      ready_cycle = 0;
      links_left = 0;
      last_bytes = '0;
    endfunction
  endclass

  // one copy walking its packet
  class walker;
    packet pkt;
    int index;
    bit half;
    bit locked;
    int slot;

    function new(packet pkt);
      this.pkt = pkt;
      index = 0;
      half = 0;
      locked = 0;
    endfunction

    function pair_t pair();
      return pkt.pairs[index];
    endfunction

    function bit finished();
      return index >= pkt.pairs.size();
    endfunction
  endclass

endpackage
