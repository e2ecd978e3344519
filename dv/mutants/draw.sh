#!/bin/sh
# Mutant draw
set -eu

seed=${MUTANT_SEED:-ribadeo-htm-mutants}
per_class=${MUTANT_PER_CLASS:-15}
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
prefix=${MUTANT_PREFIX:-m}
areas=${MUTANT_AREAS:-}

# Map RTL files to units and unit tests
units='
rtl/rbh_arrays_tag.v  rbh_arrays_tag rbh_arrays
rtl/rbh_arrays_bank.v rbh_arrays_bank rbh_arrays
rtl/rbh_victim.v      rbh_victim     rbh_victim
rtl/rbh_ldpipe.v      rbh_ldpipe     rbh_ldpipe
rtl/rbh_ld_replayq.v  rbh_ld_replayq rbh_ldpipe
rtl/rbh_stpipe.v      rbh_stpipe     rbh_stpipe
rtl/rbh_st_smb.v      rbh_st_smb     rbh_stpipe
rtl/rbh_st_hold.v     rbh_st_hold    rbh_stpipe
rtl/rbh_st_port.v     rbh_st_port    rbh_stpipe
rtl/rbh_st_ccq.v      rbh_st_ccq     rbh_stpipe
rtl/rbh_mshr.v        rbh_mshr       rbh_mshr
rtl/rbh_mshr_alloc.v  rbh_mshr_alloc rbh_mshr
rtl/rbh_mshr_entry.v  rbh_mshr_entry rbh_mshr
rtl/rbh_mshr_rfb.v    rbh_mshr_rfb   rbh_mshr
rtl/rbh_mshr_wake.v   rbh_mshr_wake  rbh_mshr
rtl/rbh_wbuf.v        rbh_wbuf       rbh_mshr
rtl/rbh_snoop.v       rbh_snoop      rbh_snoop
rtl/rbh_coh_mesi.v    rbh_coh_mesi   rbh_snoop
rtl/rbh_sig.v         rbh_sig        rbh_sig
rtl/lib/rbh_h3.v      rbh_h3         rbh_sig
rtl/rbh_txctl.v       rbh_txctl      rbh_txctl
rtl/rbh_csr.v         rbh_csr        rbh_csr
rtl/rbh_coh.v         rbh_coh        rbh_coh
rtl/rbh_coh_grant.v   rbh_coh_grant  rbh_coh
rtl/lib/rbh_credit.v  rbh_credit     rbh_coh
'

# Take the files of an area list instead, one pattern each
if [ -n "$areas" ]; then
  units=$(grep -Ev '^[[:space:]]*(#|$)' "$areas")
fi

# Words of a target name that make a line control
control_words='valid vld v ready rdy pready state phase fsm en enable we
read write wr rd re grant gnt granted sel select pick rr oh onehot way idx index
count cnt ptr head tail flag busy full empty room pend pending wait park hit
miss eq equal same match req rereq ack acked wack mack accept take stall block
blocked hold abort aborted commit capacity found live present crd credit owed
held avail kill killed discard drop dropped dead lost replay retry wake woken
wakeable done lock locked nest depth rbits wbits unique dirty clean inv mark
push pop alloc free retire fire start send sent issue insert release released
drain conflict det active idle disabled eligible elig owners plru older younger
youngest oldest prio priority urgent overdue aged backoff ok err slverr
pslverr irq uc fly inflight got need want can has is open staged tx dep
contender cand beat beats rsv'

# Last words that make a line data whatever comes before
data_words='addr address line set tag ctag data rdata wdata be mask id code cause
value seed hash offset dwa acc op kind hart byte txn'

tmp=$(mktemp -d)
trap 'rm -rf "$tmp"' EXIT

# List candidate lines of every unit file present
echo "draw: listing candidate lines"
echo "$units" | while read -r file unit test pattern; do
  [ -n "$file" ] || continue
  if [ ! -f "$file" ]; then
    echo "draw: $file missing, skipped" >&2
    continue
  fi
  awk -v file="$file" -v unit="$unit" -v test="$test" -v pattern="${pattern:-}" -v words="$control_words" -v datawords="$data_words" '
    function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }
    BEGIN {
      area = test
      n = split(words, list, /[ \n]+/)
      for (i = 1; i <= n; i++) control[list[i]] = 1
      n = split(datawords, list, /[ \n]+/)
      for (i = 1; i <= n; i++) data[list[i]] = 1
    }
    {
      raw = $0
      code = raw
      cut = index(code, "//")
      if (cut) code = substr(code, 1, cut - 1)
      text = trim(code)
    }

    # Skip block comments
    inblock { if (index(raw, "*/")) inblock = 0; next }
    text ~ /^\/\*/ { if (!index(raw, "*/")) inblock = 1; next }

    # Skip module headers up to the closing parenthesis
    text ~ /^module / { header = 1 }
    header { if (text ~ /^\);/) header = 0; next }

    # Track reset branches by begin and end
    text ~ /^if \(!rst_n\) begin$/ { reset = 1; rdepth = 0 }
    reset && text ~ /^end( |$)/ && rdepth == 0 && !(text ~ /^if/) { reset = 0 }

    {
      if (reset && text ~ /begin$/ && !(text ~ /^if \(!rst_n\)/)) rdepth++
      if (reset && text ~ /^end/ && rdepth > 0) rdepth--
    }

    # Track two-hart generate blocks, whose else branch serves one hart
    smt && text ~ /^end/ && sdepth == 0 { smt = 0 }
    smt {
      if (text ~ /begin( : [A-Za-z0-9_]+)?$/) sdepth++
      if (text ~ /^end/) sdepth--
    }
    text ~ /^if \((NUM_HARTS > 1|STORE_QUERY)\) begin/ { smt = 1; sdepth = 0 }

    # Keep only the lines of an area, and run two-hart lines on that top
    pattern != "" && (text ~ /NUM_HARTS|STORE_QUERY/ || text !~ pattern) { next }
    pattern != "" { test = (area ~ /:/) ? area : (smt ? "smt2:" : "st:") area }

    # Skip declarations, loop headers, directives and instances
    text == "" { next }
    text ~ /^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|function|endfunction|task|endtask|for|while|always|generate|endgenerate|endmodule|endcase|case|casez|default|begin|end)([^A-Za-z0-9_]|$)/ {
      if (!(text ~ /^(end else if|default *:.*=)/)) next
    }
    text ~ /^(`(include|define|undef|ifdef|ifndef|else|endif|timescale)|\.|\)|#|rbh_[a-z0-9_]+ )/ { next }

    # Keep conditions
    text ~ /(^|[ ])if \(/ {
      printf "%s\t%s\t%s\t%d\tcontrol\t%d\t%s\n", file, unit, test, NR, reset, raw
      next
    }

    # Keep assignments and classify by their target name
    {
      pos = 0
      a = index(code, " = ")
      b = index(code, " <= ")
      if (a && (!b || a < b)) pos = a
      else if (b) pos = b
      if (!pos) next
      lhs = trim(substr(code, 1, pos - 1))
      sub(/^assign[ ]+/, "", lhs)
      sub(/^[A-Za-z0-9_`'"'"']+:[ ]+/, "", lhs)
      if (lhs ~ /^unused/) next
      if (!(lhs ~ /^[{A-Za-z_]/)) next
      gsub(/\[[^]]*\]/, "", lhs)
      gsub(/[{},]/, " ", lhs)
      class = "data"
      m = split(lhs, names, /[ ]+/)
      for (i = 1; i <= m; i++) {
        k = split(names[i], parts, /_/)
        while (k > 1 && parts[k] ~ /^(reg|next|comb|mem|vec|q|d)$/) k--
        if (parts[k] in data) continue
        for (j = 1; j <= k; j++) if (parts[j] in control) class = "control"
      }
      printf "%s\t%s\t%s\t%d\t%s\t%d\t%s\n", file, unit, test, NR, class, reset, raw
    }
  ' "$file"
done > "$tmp/candidates"

# Keep the candidate list when asked
if [ -n "${MUTANT_LIST:-}" ]; then
  cp "$tmp/candidates" "$MUTANT_LIST"
fi

total=$(wc -l < "$tmp/candidates")
controls=$(awk -F '\t' '$5 == "control"' "$tmp/candidates" | wc -l)
echo "draw: $total candidate lines, $controls control"

# Start the table or read what it already holds
if [ ! -f "$table" ]; then
  {
    echo '# Deliberate test bugs. Each row is applied only to a copy of the tree, never to the product.'
    printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\tstatus\n'
  } > "$table"
fi
last_id=$(awk -F '\t' -v prefix="$prefix" '$1 ~ "^" prefix "[0-9]+$" { n = substr($1, length(prefix) + 1) + 0; if (n > max) max = n } END { print max + 0 }' "$table")

# Give every later draw its own seed
if [ "$last_id" -gt 0 ]; then
  seed="$seed+$last_id"
fi
echo "draw: seed $seed"

# Expand the seed into a fixed random source for shuf
count=0
while [ $count -lt 2048 ]; do
  printf '%s %d\n' "$seed" $count | sha256sum
  count=$((count + 1))
done | cut -c1-64 > "$tmp/random"

# Draw each area of an area list on its own, data first, so that an area
# short of data lines makes up the count with control lines
groups=all
classes="control data"
if [ -n "$areas" ]; then
  groups=$(grep -Ev '^[[:space:]]*(#|$)' "$areas" | awk '{ sub(/^[a-z0-9]+:/, "", $3); if (!($3 in seen)) print $3; seen[$3] = 1 }')
  classes="data control"
fi

# Draw each class and pick its operator
next_id=$((last_id + 1))
for group in $groups; do
short=0
for class in $classes; do
  have=$(awk -F '\t' -v class="$class" -v prefix="$prefix" -v group="$group" '
    { area = $9; sub(/^[a-z0-9]+:/, "", area) }
    $1 ~ "^" prefix "[0-9]+$" && $5 == class && (group == "all" || area == group)' "$table" | wc -l)
  want=$per_class
  [ $class = control ] && want=$((${MUTANT_CONTROL:-$per_class} + short))
  [ $class = data ] && want=${MUTANT_DATA:-$per_class}
  need=$((want - have))
  if [ $need -le 0 ]; then
    echo "draw: $group $class already has $have rows"
    continue
  fi
  echo "draw: $group $class needs $need rows"

  awk -F '\t' -v class="$class" -v group="$group" '
    { area = $3; sub(/^[a-z0-9]+:/, "", area) }
    $5 == class && (group == "all" || area == group)' "$tmp/candidates" |
    shuf --random-source="$tmp/random" |
    awk -F '\t' -v seed="$seed" -v prefix="$prefix" -v need=$need -v id=$next_id -v table="$table" '
    function trim(s) { sub(/^[ \t]+/, "", s); sub(/[ \t]+$/, "", s); return s }

    # Hash a string with a fixed polynomial
    function hash(s,   h, i) {
      h = 7
      for (i = 1; i <= length(s); i++) h = (h * 31 + ord[substr(s, i, 1)]) % 1000003
      return h
    }

    # Find the closing parenthesis matching the one at start
    function close_paren(s, start,   depth, i, c) {
      depth = 0
      for (i = start; i <= length(s); i++) {
        c = substr(s, i, 1)
        if (c == "(") depth++
        if (c == ")" && --depth == 0) return i
      }
      return 0
    }

    # Replace the first of two tokens with the other
    function swap_first(s, from, x, y,   body, p, q) {
      body = substr(s, from)
      p = index(body, x)
      q = index(body, y)
      if (p && (!q || p < q)) return substr(s, 1, from + p - 2) y substr(body, p + length(x))
      if (q) return substr(s, 1, from + q - 2) x substr(body, q + length(y))
      return ""
    }

    # Read a Verilog literal and write it back changed by one
    function literal_step(lit,   w, base, digits, v, i, c, maxv) {
      if (lit ~ /^[0-9]+$/) return (lit + 1) ""
      w = substr(lit, 1, index(lit, "'"'"'") - 1) + 0
      base = substr(lit, index(lit, "'"'"'") + 1, 1)
      digits = substr(lit, index(lit, "'"'"'") + 2)
      gsub(/_/, "", digits)
      v = 0
      for (i = 1; i <= length(digits); i++) {
        c = index("0123456789abcdef", tolower(substr(digits, i, 1))) - 1
        if (c < 0) return ""
        v = v * (base == "h" ? 16 : (base == "b" ? 2 : 10)) + c
      }
      maxv = 2 ^ w - 1
      return w "'"'"'d" (v < maxv ? v + 1 : v - 1)
    }

    function op_cond_invert(s, start,   p, q) {
      if (!is_if) return ""
      p = index(s, "if (")
      q = close_paren(s, p + 3)
      if (!q) return ""
      return substr(s, 1, p + 3) "!(" substr(s, p + 4, q - p - 4) "))" substr(s, q + 1)
    }

    function op_and_or(s, start) { return swap_first(s, start, " && ", " || ") }
    function op_eq_ne(s, start) { return swap_first(s, start, " == ", " != ") }
    function op_const_flip(s, start) { return swap_first(s, start, "1'"'"'b0", "1'"'"'b1") }
    function op_bit_and_or(s, start) { return swap_first(s, start, " & ", " | ") }

    function op_drop_term(s, start,   body, cut) {
      body = substr(s, start)
      if (!match(body, / [+|^] [~!]?([A-Za-z_`][A-Za-z0-9_$.]*(\[[^]]*\])*|[0-9]+'"'"'[bdh][0-9a-fA-F_]+)[ ;),}]/)) return ""
      cut = RLENGTH - 1
      return substr(s, 1, start + RSTART - 2) substr(body, RSTART + cut)
    }

    function op_off_by_one(s, start,   body, lit, opr, head, tail, sp) {
      body = substr(s, start)
      if (match(body, / (==|!=) [0-9]+('"'"'[bdh][0-9a-fA-F_]+)?[ ;),}]/)) {
        head = substr(body, RSTART, RLENGTH - 1)
        sp = index(substr(head, 2), " ") + 1
        lit = substr(head, sp + 1)
        lit = literal_step(lit)
        if (lit == "") return ""
        return substr(s, 1, start + RSTART - 2) substr(head, 1, sp) lit substr(body, RSTART + RLENGTH - 1)
      }
      if (match(body, / (<|<=|>|>=) ([0-9]+|[0-9]+'"'"'[bdh][0-9a-fA-F_]+|`?[A-Z][A-Z0-9_]*)[ ;),}]/)) {
        head = substr(body, RSTART, RLENGTH - 1)
        sp = index(substr(head, 2), " ") + 1
        opr = substr(head, 2, sp - 2)
        tail = substr(head, sp)
        if (opr == "<") opr = "<="
        else if (opr == "<=") opr = "<"
        else if (opr == ">") opr = ">="
        else opr = ">"
        return substr(s, 1, start + RSTART - 1) opr tail substr(body, RSTART + RLENGTH - 1)
      }
      return ""
    }

    function op_mux_swap(s, start,   body, p, q, e, a, b) {
      body = substr(s, start)
      if (!(body ~ /;[ ]*$/)) return ""
      p = index(body, " ? ")
      q = index(body, " : ")
      if (!p || !q || q < p) return ""
      if (index(substr(body, p + 3), " ? ") || index(substr(body, q + 3), " : ")) return ""
      e = index(body, ";")
      a = substr(body, p + 3, q - p - 3)
      b = substr(body, q + 3, e - q - 3)
      if (a == b) return ""
      return substr(s, 1, start + p + 1) b " : " a substr(body, e)
    }

    function op_reset_value(s, start,   body, v) {
      if (!in_reset || !is_nonblocking) return ""
      body = substr(s, start)
      if (!match(body, /;[ ]*$/)) return ""
      v = substr(body, 1, RSTART - 1)
      if (v ~ /\{1'"'"'b0\}\}$/) sub(/1'"'"'b0\}\}$/, "1'"'"'b1}}", v)
      else if (v ~ /\{1'"'"'b1\}\}$/) sub(/1'"'"'b1\}\}$/, "1'"'"'b0}}", v)
      else if (v ~ /^[0-9]+'"'"'[bdh]0+$/) v = substr(v, 1, index(v, "'"'"'") + 1) "1"
      else if (v ~ /^[0-9]+'"'"'[bdh][0-9a-fA-F_]+$/) v = substr(v, 1, index(v, "'"'"'") + 1) "0"
      else v = "~(" v ")"
      return substr(s, 1, start - 1) v substr(body, RSTART)
    }

    function op_negate_rhs(s, start,   body) {
      if (is_if) return ""
      body = substr(s, start)
      if (!match(body, /;[ ]*$/)) return ""
      return substr(s, 1, start - 1) "~(" substr(body, 1, RSTART - 1) ")" substr(body, RSTART)
    }

    function apply(k, s, start) {
      if (k == 0) return op_cond_invert(s, start)
      if (k == 1) return op_and_or(s, start)
      if (k == 2) return op_eq_ne(s, start)
      if (k == 3) return op_const_flip(s, start)
      if (k == 4) return op_drop_term(s, start)
      if (k == 5) return op_off_by_one(s, start)
      if (k == 6) return op_mux_swap(s, start)
      if (k == 7) return op_reset_value(s, start)
      if (k == 8) return op_bit_and_or(s, start)
      return op_negate_rhs(s, start)
    }

    BEGIN {
      for (i = 32; i < 127; i++) ord[sprintf("%c", i)] = i
      split("cond-invert and-or eq-ne const-flip drop-term off-by-one mux-swap reset-value bit-and-or negate-rhs", opname, " ")
      nops = 10

      # Skip lines already in the table
      while ((getline row < table) > 0) {
        split(row, field, "\t")
        seen[field[3] "\t" trim(field[7])] = 1
      }
    }

    {
      file = $1; unit = $2; test = $3; line = $4; cls = $5; in_reset = $6
      raw = $0
      for (i = 1; i <= 6; i++) raw = substr(raw, index(raw, "\t") + 1)
      text = trim(raw)
      if ((file "\t" text) in seen) next

      # Split off a trailing comment
      comment = ""
      cut = index(text, "//")
      if (cut) { comment = " " substr(text, cut); text = trim(substr(text, 1, cut - 1)) }

      # Find where the mutable expression starts
      is_if = (text ~ /(^|[ ])if \(/)
      is_nonblocking = 0
      if (is_if) {
        start = index(text, "if (")
      } else {
        a = index(text, " = ")
        b = index(text, " <= ")
        if (a && (!b || a < b)) start = a + 3
        else { start = b + 4; is_nonblocking = 1 }
      }

      # Take the first operator that applies, from a hashed start
      first = hash(seed "|" file "|" text) % nops
      for (step = 0; step < nops; step++) {
        k = (first + step) % nops
        mutated = apply(k, text, start)
        if (mutated != "" && mutated != text) break
      }
      if (step == nops) next

      printf "%s%02d\t%s\t%s\t%d\t%s\t%s\t%s\t%s\t%s\tdrawn\n", prefix, id, unit, file, line, cls, opname[k + 1], text comment, mutated comment, test
      seen[file "\t" text comment] = 1
      id++
      if (--need == 0) exit
    }
  ' > "$tmp/rows.$class"

  drawn=$(wc -l < "$tmp/rows.$class")
  echo "draw: $group $class drew $drawn rows"
  if [ "$drawn" -lt "$need" ] && [ -n "$areas" ] && [ $class = data ]; then
    short=$((need - drawn))
  elif [ "$drawn" -lt "$need" ]; then
    echo "draw: not enough $group $class candidates" >&2
    exit 1
  fi
  cat "$tmp/rows.$class" >> "$table"
  next_id=$((next_id + drawn))
done
done

echo "draw: table has $(grep -c "^$prefix[0-9]" "$table") rows"
