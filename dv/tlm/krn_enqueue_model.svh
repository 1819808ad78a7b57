// Frames admitted and not yet enqueued

// A queue limit is checked against the enqueued depth, so a frame that ended
// on receive may still be missing from the depth that a later decision sees.
// Per ingress port these are the frames whose cells wait in the receive FIFO
// and up to repl_frames multicast frames waiting in the replicator. The
// specification gives no time bound for either, so the count alone decides.
class krn_enqueue_model;
  bit          enabled;
  int unsigned fifo_cells;
  int unsigned repl_frames;
  int unsigned keep;

  // ended frames of each ingress port, oldest first, with the cells received
  // on the port up to and including each one
  krn_frame    ended      [krn_pkg::MaxCopies] [$];
  longint      ended_mark [krn_pkg::MaxCopies] [$];
  longint      cells_in   [krn_pkg::MaxCopies];

  function new(int unsigned ports);
    enabled = 0;
    fifo_cells = (ports > 4) ? 32 : 8;
    repl_frames = 16;
    keep = 96;
  endfunction

  function void clear();
    foreach (ended[p]) begin
      ended[p].delete();
      ended_mark[p].delete();
      cells_in[p] = 0;
    end
  endfunction

  // Record a frame that wrote cells, at its last beat
  function void frame_end(krn_frame frame);
    int p = frame.ingress;
    cells_in[p] += frame.cells();
    ended[p].push_back(frame);
    ended_mark[p].push_back(cells_in[p]);
    while (ended[p].size() > keep) begin
      void'(ended[p].pop_front());
      void'(ended_mark[p].pop_front());
    end
  endfunction

  // Mark the ended frames of port p that may still wait for their enqueue
  // when a frame of deciding_port takes its decision at its first cell
  function void waiting(int p, int deciding_port, ref bit ids[int unsigned]);
    longint received = cells_in[p] + ((p == deciding_port) ? 1 : 0);
    int unsigned in_replicator = 0;
    for (int i = ended[p].size() - 1; i >= 0; i--) begin
      if (received - ended_mark[p][i] < fifo_cells) ids[ended[p][i].id] = 1'b1;
      else if (ended[p][i].multicast && in_replicator < repl_frames) begin
        ids[ended[p][i].id] = 1'b1;
        in_replicator++;
      end else if (in_replicator >= repl_frames) break;
    end
  endfunction
endclass
