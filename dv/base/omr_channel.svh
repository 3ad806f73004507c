// omr_channel: a FIFO between two components, mailbox-like. depth 0 is unbounded; with a
// depth, put() blocks while the channel is full. get() and peek() block while it is empty.
class omr_channel #(
    type T = int
);
  string           name;
  int unsigned     depth;
  protected T      q       [$];
  protected event  changed;
  longint unsigned n_put;
  longint unsigned n_get;

  function new(string name = "channel", int unsigned depth = 0);
    this.name  = name;
    this.depth = depth;
  endfunction

  task put(T item);
    while (depth != 0 && q.size() >= depth) @(changed);
    q.push_back(item);
    n_put++;
    ->changed;
  endtask

  function bit try_put(T item);
    if (depth != 0 && q.size() >= depth) return 1'b0;
    q.push_back(item);
    n_put++;
    ->changed;
    return 1'b1;
  endfunction

  task get(output T item);
    while (q.size() == 0) @(changed);
    item = q.pop_front();
    n_get++;
    ->changed;
  endtask

  function bit try_get(output T item);
    if (q.size() == 0) return 1'b0;
    item = q.pop_front();
    n_get++;
    ->changed;
    return 1'b1;
  endfunction

  task peek(output T item);
    while (q.size() == 0) @(changed);
    item = q[0];
  endtask

  function int size();
    return q.size();
  endfunction

  // Waits until the channel holds no item.
  task wait_empty();
    while (q.size() != 0) @(changed);
  endtask
endclass
