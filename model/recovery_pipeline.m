const
  SEQ_SPACE : 4;
  SEQ_HALF : 2;
  HIST_LEN : 2;
  TICK_MAX : 0;
  LAT_SPACE : 3;
  LAT_LIMIT : 0;
  FORWARD : true;
  RESET_OVERRIDES_FORWARD : true;
  SWEEP_WRITES : true;

type
  seq_t : 0..SEQ_SPACE - 1;
  delta_t : -SEQ_HALF..SEQ_HALF - 1;
  stream_t : scalarset(2);
  lat_t : 0..LAT_SPACE - 1;
  kind_t : enum { FRAME, SWEEP };

  rcvy_t : record
    take_any : boolean;
    rseq : seq_t;
    hist : array [0..HIST_LEN - 1] of boolean;
    ticks : 0..TICK_MAX;
    lat : lat_t;
  end;

  op_t : record
    valid : boolean;
    kind : kind_t;
    stream : stream_t;
    seq : seq_t;
    test : boolean;
    lat_reset : boolean;
    reset_seen : boolean;
    data : rcvy_t;
    result : rcvy_t;
    ref_result : rcvy_t;
    ref_pass : boolean;
    ref_latent : boolean;
  end;

var
  ram : array [stream_t] of rcvy_t;
  reset_pending : array [stream_t] of boolean;
  s2 : op_t;
  s3 : op_t;
  ref : array [stream_t] of rcvy_t;

-- state values

procedure reset_recovery(var st : rcvy_t);
begin
  st.take_any := true;
  undefine st.rseq;
  undefine st.hist;
  undefine st.ticks;
end;

procedure reset_all(var st : rcvy_t);
begin
  reset_recovery(st);
  st.lat := 0;
end;

function same(a : rcvy_t; b : rcvy_t) : boolean;
begin
  if a.take_any != b.take_any | a.lat != b.lat then
    return false;
  endif;
  if a.take_any then
    return true;
  endif;
  return a.rseq = b.rseq & a.ticks = b.ticks &
         forall i : 0..HIST_LEN - 1 do a.hist[i] = b.hist[i] endforall;
end;

procedure clear_op(var op : op_t);
begin
  undefine op;
  op.valid := false;
end;

function delta_of(seq : seq_t; rseq : seq_t) : delta_t;
var d : 0..SEQ_SPACE - 1;
begin
  d := (seq + SEQ_SPACE - rseq) % SEQ_SPACE;
  if d >= SEQ_HALF then
    return d - SEQ_SPACE;
  endif;
  return d;
end;

-- vector recovery with the reset timer and the latent error count
function recover(var st : rcvy_t; seq : seq_t) : boolean;
var d : delta_t;
var pass : boolean;
begin
  if st.take_any then
    st.take_any := false;
    st.rseq := seq;
    for i : 0..HIST_LEN - 1 do
      st.hist[i] := (i = 0);
    endfor;
    pass := true;
  else
    d := delta_of(seq, st.rseq);
    if d >= HIST_LEN | d <= -HIST_LEN then
      pass := false;
    elsif d <= 0 then
      pass := !st.hist[-d];
      st.hist[-d] := true;
    else
      for i := HIST_LEN - 1 to 0 by -1 do
        if i >= d then
          st.hist[i] := st.hist[i - d];
        else
          st.hist[i] := false;
        endif;
      endfor;
      st.hist[0] := true;
      st.rseq := seq;
      pass := true;
    endif;
  endif;
  if pass then
    st.ticks := TICK_MAX;
    st.lat := (st.lat + 1) % LAT_SPACE;
  else
    st.lat := (st.lat + LAT_SPACE - 1) % LAT_SPACE;
  endif;
  return pass;
end;

function latent_error(st : rcvy_t) : boolean;
begin
  return st.lat > LAT_LIMIT & st.lat < LAT_SPACE - LAT_LIMIT;
end;

-- one operation applied to a state, returns the frame's pass decision. A sweep visit
-- applies the reset timer, then the latent error test (which changes nothing here), then
-- the latent error reset when it is due.
function apply(var st : rcvy_t; kind : kind_t; seq : seq_t; lat_reset : boolean) : boolean;
begin
  if kind = FRAME then
    return recover(st, seq);
  endif;
  if !st.take_any then
    if st.ticks = 0 then
      reset_recovery(st);
    else
      st.ticks := st.ticks - 1;
    endif;
  endif;
  if lat_reset then
    st.lat := 0;
  endif;
  return false;
end;

-- every operation writes its state back; without SWEEP_WRITES a visit writes nothing
function writes(op : op_t) : boolean;
begin
  return op.kind = FRAME | SWEEP_WRITES;
end;

-- start

startstate "idle"
  for s : stream_t do
    reset_all(ram[s]);
    reset_all(ref[s]);
    reset_pending[s] := false;
  endfor;
  clear_op(s2);
  clear_op(s3);
endstartstate;

-- one clock cycle with an optional new operation and an optional commit flip. A new
-- operation reads the table in the cycle it enters (stage 1), so it is held upstream
-- while stage 3 writes.
ruleset offer : boolean; kind : kind_t; stream : stream_t; seq : seq_t;
        test : boolean; lat_reset : boolean; flip : boolean; flip_stream : stream_t do
  rule "clock"
    (offer | (kind = FRAME & seq = 0 & !test & !lat_reset)) &
    (kind = FRAME | seq = 0) &
    (kind = SWEEP | (!test & !lat_reset)) &
    (flip | flip_stream = stream) &
    (!offer | !(s3.valid & writes(s3)))
  ==>
  var n3 : op_t;
  var n2 : op_t;
  var base : rcvy_t;
  var pass : boolean;
  var latent : boolean;
  begin
    -- stage 3 writes
    if s3.valid & writes(s3) then
      ram[s3.stream] := s3.result;
    endif;

    -- stage 2 computes on read data, forwarded data or the reset value
    clear_op(n3);
    if s2.valid then
      if s2.reset_seen & RESET_OVERRIDES_FORWARD then
        base := s2.data;
      elsif FORWARD & s3.valid & writes(s3) & s3.stream = s2.stream then
        base := s3.result;
      else
        base := s2.data;
      endif;
      latent := latent_error(base);
      pass := apply(base, s2.kind, s2.seq, s2.lat_reset);
      if !same(base, s2.ref_result) then
        error "pipeline state differs from the sequential result";
      endif;
      if s2.kind = FRAME & pass != s2.ref_pass then
        error "pipeline decision differs from the sequential decision";
      endif;
      if s2.kind = SWEEP & s2.test & latent != s2.ref_latent then
        error "latent error signal differs from the sequential result";
      endif;
      n3 := s2;
      n3.result := base;
      undefine n3.seq;
      undefine n3.test;
      undefine n3.lat_reset;
      undefine n3.data;
      undefine n3.ref_result;
      undefine n3.ref_pass;
      undefine n3.ref_latent;
    endif;

    -- stage 1 reads the table and takes a pending reset
    clear_op(n2);
    if offer then
      n2.valid := true;
      n2.kind := kind;
      n2.stream := stream;
      if kind = FRAME then
        n2.seq := seq;
      else
        n2.test := test;
        n2.lat_reset := lat_reset;
      endif;
      n2.reset_seen := reset_pending[stream];
      if reset_pending[stream] then
        reset_all(n2.data);
      else
        n2.data := ram[stream];
      endif;
      reset_pending[stream] := false;

      -- sequential reference in the order of the reads
      if kind = SWEEP & test then
        n2.ref_latent := latent_error(ref[stream]);
      endif;
      pass := apply(ref[stream], kind, seq, lat_reset);
      if kind = FRAME then
        n2.ref_pass := pass;
      endif;
      n2.ref_result := ref[stream];
    endif;

    -- a flip at the end of the cycle orders after this cycle's read
    if flip then
      reset_pending[flip_stream] := true;
      reset_all(ref[flip_stream]);
    endif;

    s3 := n3;
    s2 := n2;
  endrule;
endruleset;

-- properties

invariant "idle table equals the sequential state"
  s2.valid | s3.valid |
  forall s : stream_t do
    reset_pending[s] | same(ram[s], ref[s])
  endforall;

liveness "pipeline drains" !s2.valid & !s3.valid;
