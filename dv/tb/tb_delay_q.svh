// In-order queue whose items become due after a delay
class tb_delay_q #(
    type T = logic
);
  T items[$];
  longint due[$];
  longint last_due = 0;

  function void push(T item, longint when);
    if (when < last_due) when = last_due;
    last_due = when;
    items.push_back(item);
    due.push_back(when);
  endfunction

  function bit ready(longint now);
    return items.size() > 0 && due[0] <= now;
  endfunction

  function T front();
    return items[0];
  endfunction

  function void pop();
    void'(items.pop_front());
    void'(due.pop_front());
  endfunction

  function int size();
    return items.size();
  endfunction
endclass

// Flits expected on a channel, matched in any order
class tb_expect_q #(
    type T = logic
);
  T items[$];

  function void push(T item);
    items.push_back(item);
  endfunction

  function bit take(T item);
    foreach (items[i])
    if (items[i] == item) begin
      items.delete(i);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function int size();
    return items.size();
  endfunction
endclass
