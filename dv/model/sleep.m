-- ============================================================================
-- sleep.m : egress sleep, wake and drain handshake
-- ============================================================================

-- One egress slice of elh_pwr and elh_out_port against its link layer, one
-- rule per core cycle. All packets use one VC and carry a head and a tail.

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  IdleTime    : 2;   -- quiet cycles before the request rises
  FifoDepth   : 2;   -- egress FIFO entries
  ColDepth    : 2;   -- column buffer entries for the port
  MaxPackets  : 3;   -- packets selected over one run
  WakeTime    : 4;   -- acknowledge high at most WakeTime + 1 cycles after the request falls
  WaitBound   : 7;   -- cycles a selected packet may find the arbiter blocked

type
  packets_t : 0..MaxPackets;
  fifo_t    : 0..FifoDepth;
  col_t     : 0..ColDepth;
  idle_t    : 0..IdleTime;
  wake_t    : 0..WakeTime;
  wait_t    : 0..WaitBound;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  -- power slice
  req        : boolean;    -- out_sleep_req flop
  req_d      : boolean;    -- out_sleep_req one cycle ago
  ack_q      : boolean;    -- out_sleep_ack registered
  idle       : idle_t;     -- quiet cycles seen, undefined while not awake
  sel_q      : boolean;    -- select of an input port registered
  inc_q      : boolean;    -- select count stage
  pending    : packets_t;  -- packets selected and not yet sent
  tail_q     : boolean;    -- a tail sent last cycle

  -- data path
  upstream   : packets_t;  -- counted packets whose head is not in the column buffer
  arr_tail   : boolean;    -- the next flit to arrive is a tail
  col        : col_t;      -- flits in the column buffers
  vc_held    : boolean;    -- output VC held, the next grant is a tail
  fifo       : fifo_t;     -- egress FIFO fill; out_valid is fifo > 0
  send_tail  : boolean;    -- the next flit sent is a tail

  -- link layer
  ack        : boolean;    -- out_sleep_ack
  wake_count : wake_t;     -- cycles since the request fell, defined while waking

  -- run bookkeeping
  injected   : packets_t;
  delivered  : packets_t;
  wait_count : wait_t;     -- defined while a packet waits behind sleep

-- ----------------------------------------------------------------------------
-- One core cycle
-- ----------------------------------------------------------------------------
-- Inputs chosen per cycle: a header selecting the port, out_ready, a
-- consolidation restore, the link acknowledging an entry, and the link
-- ending a wake early.
ruleset sel : boolean; ready : boolean; restore : boolean;
        raise_ack : boolean; drop_ack : boolean do
  rule "cycle"
    (!sel | injected < MaxPackets) &
    (!raise_ack | (req & !ack)) &
    (!drop_ack | (ack & !req))
  ==>
  var
    block      : boolean;
    grant      : boolean;
    send       : boolean;
    quiet      : boolean;
    wake       : boolean;
    tail_sent  : boolean;
    arrive     : boolean;
    req_next   : boolean;
    ack_next   : boolean;
  begin
    -- arbiter gate from flops only
    block := req | req_d | ack_q;

    grant := col > 0 & fifo < FifoDepth & !block;
    send  := fifo > 0 & ready;

    -- link layer checks on what it receives
    if send & ack then
      error "flit while the link is asleep";
    endif;
    if send & req then
      error "flit while the request is high";
    endif;
    if req & !req_d & ack then
      error "request while the link is still waking";
    endif;

    tail_sent := send & send_tail;

    -- request
    wake  := pending > 0 | sel_q | inc_q | col > 0 | restore;
    quiet := !send & !wake & fifo = 0 & !vc_held;
    if req then
      req_next := !wake;
    else
      req_next := !block & quiet & !isundefined(idle) & idle = IdleTime;
    endif;

    -- wait behind sleep
    if block & injected > delivered then
      if isundefined(wait_count) then
        wait_count := 1;
      elsif wait_count = WaitBound then
        error "a packet waits past the wake bound";
      else
        wait_count := wait_count + 1;
      endif;
    else
      undefine wait_count;
    endif;

    -- link acknowledge, from the request it sees this cycle
    ack_next := ack;
    if ack then
      if req then
        undefine wake_count;
      elsif drop_ack | (!isundefined(wake_count) & wake_count = WakeTime) then
        ack_next := false;
        undefine wake_count;
      elsif isundefined(wake_count) then
        wake_count := 1;
      else
        wake_count := wake_count + 1;
      endif;
    elsif raise_ack then
      ack_next := true;
    endif;

    -- idle count, kept only while the port is awake
    if req_next | req | req_d | ack_q then
      undefine idle;
    elsif quiet & !isundefined(idle) then
      if idle < IdleTime then
        idle := idle + 1;
      endif;
    else
      idle := 0;
    endif;

    -- packets from the inputs
    arrive := (upstream > 0 | arr_tail) & col < ColDepth;
    if sel then
      injected := injected + 1;
    endif;
    pending := pending + (inc_q ? 1 : 0) - (tail_q ? 1 : 0);
    tail_q  := tail_sent;
    if arrive then
      if arr_tail then
        arr_tail := false;
      else
        upstream := upstream - 1;
        arr_tail := true;
      endif;
    endif;
    if inc_q then
      upstream := upstream + 1;
    endif;
    inc_q := sel_q;
    sel_q := sel;

    -- column buffer, egress FIFO, link
    col := col + (arrive ? 1 : 0) - (grant ? 1 : 0);
    if grant then
      vc_held := !vc_held;
    endif;
    fifo := fifo + (grant ? 1 : 0) - (send ? 1 : 0);
    if send then
      send_tail := !send_tail;
    endif;
    if tail_sent then
      delivered := delivered + 1;
    endif;

    -- registers
    ack_q := ack;
    req_d := req;
    req   := req_next;
    ack   := ack_next;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  req       := false;
  req_d     := false;
  ack_q     := false;
  idle      := 0;
  sel_q     := false;
  inc_q     := false;
  pending   := 0;
  tail_q    := false;
  upstream  := 0;
  arr_tail  := false;
  col       := 0;
  vc_held   := false;
  fifo      := 0;
  send_tail := false;
  ack       := false;
  undefine wake_count;
  injected  := 0;
  delivered := 0;
  undefine wait_count;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "no flit offered while the lane sleeps"
  fifo > 0 -> !req & !ack;

invariant "request only when drained"
  req & !req_d -> fifo = 0 & col = 0 & !vc_held & !send_tail;

invariant "every selected packet accounted for"
  injected + (tail_q ? 1 : 0) = delivered + pending + (sel_q ? 1 : 0) + (inc_q ? 1 : 0);

invariant "no flit lost"
  2 * (injected - delivered) =
    2 * upstream + (arr_tail ? 1 : 0) + col + fifo + (send_tail ? 1 : 0)
    + 2 * (sel_q ? 1 : 0) + 2 * (inc_q ? 1 : 0)
;

liveness "every packet leaves"
  delivered = injected;

liveness "the port can sleep again"
  req & ack;

cover "header selected in the cycle the request rises"
  req & !req_d & sel_q;

cover "acknowledge rises as the request falls"
  ack & !ack_q & !req & req_d;

cover "request withdrawn before the acknowledge"
  !req & req_d & !ack;

cover "wake of a sleeping lane by a header"
  req & ack & ack_q & sel_q;

cover "restore wakes an idle lane"
  !req & req_d & ack & pending = 0 & !sel_q & !inc_q;
