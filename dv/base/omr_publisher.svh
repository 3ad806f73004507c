// omr_publisher: one-to-many broadcast of items from a monitor. Each subscriber gets its own
// unbounded channel; write() never blocks, so a slow subscriber cannot stall the monitor.
// An item is shared by reference: subscribers must not modify it.
class omr_publisher #(
    type T = int
);
  string                     name;
  protected omr_channel #(T) subs      [$];
  longint unsigned           n_written;

  function new(string name = "publisher");
    this.name = name;
  endfunction

  // A new channel that receives every item written from now on.
  function omr_channel#(T) subscribe(string sub_name = "");
    omr_channel #(T) c = new((sub_name == "") ? name : sub_name);
    subs.push_back(c);
    return c;
  endfunction

  function void write(T item);
    n_written++;
    foreach (subs[i]) void'(subs[i].try_put(item));
  endfunction
endclass
