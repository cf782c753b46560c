# Mutant operators and the logic-line filter of draw.sh
#
# Without apply=1 this reads one RTL file and prints every logic line that at
# least one operator changes, as unit, test, kind, file, line, operators and
# text. With apply=1 it reads lines of text and prints each changed by op.

# Operators, in the order they are offered
BEGIN {
  nops = split("eq ne and or lt le gt ge add sub band bor xor not inv const drop index", ops, " ")
  n = split("valid ready en enable we req ack grant gnt hold stall pop push full empty state busy " \
            "done take alloc free pend pending credit credits count cnt ptr prio fire start drain " \
            "idle pin hit miss bypass last head tail first second found update promote move " \
            "match sel go ok kill flush issue replay retire", words, " ")
  for (i = 1; i <= n; i++) control_word[words[i]] = 1
}

# Replace the first "from" in s, or return "" when there is none
function swap(s, from, to,   i) {
  i = index(s, from)
  if (!i) return ""
  return substr(s, 1, i - 1) to substr(s, i + length(from))
}

# Where the expression starts: after the assignment, or the whole condition
function expr_start(t,   a, b, c) {
  if (t ~ /^(end else if|else if|if|case|unique case) \(/) return 1
  a = index(t, " = ")
  b = index(t, " <= ")
  c = index(t, " |= ")
  if (b && (!a || b < a)) a = b + 1
  if (c && (!a || c < a)) a = c + 1
  return a ? a + 3 : 1
}

function mutate(t, op,   s, head, tail, out, rest, cond, i, d, next_char) {
  s = expr_start(t)
  head = substr(t, 1, s - 1)
  tail = substr(t, s)
  out = ""
  if (op == "eq") out = swap(tail, " == ", " != ")
  else if (op == "ne") out = swap(tail, " != ", " == ")
  else if (op == "and") out = swap(tail, " && ", " || ")
  else if (op == "or") out = swap(tail, " || ", " && ")
  else if (op == "lt") out = swap(tail, " < ", " <= ")
  else if (op == "le") out = swap(tail, " <= ", " < ")
  else if (op == "gt") out = swap(tail, " > ", " >= ")
  else if (op == "ge") out = swap(tail, " >= ", " > ")
  else if (op == "add") out = swap(tail, " + ", " - ")
  else if (op == "sub") out = swap(tail, " - ", " + ")
  else if (op == "band") out = swap(tail, " & ", " | ")
  else if (op == "bor") out = swap(tail, " | ", " & ")
  else if (op == "xor") out = swap(tail, " ^ ", " ~^ ")
  else if (op == "not") {
    # Drop the first negation
    if (match(tail, /[!~][^=^]/)) out = substr(tail, 1, RSTART - 1) substr(tail, RSTART + 1)
  } else if (op == "inv") {
    # Invert the condition of an if, or of a select that starts the expression
    if (match(t, /^(end else if|else if|if) \(/)) {
      i = RSTART + RLENGTH - 1
      rest = substr(t, i + 1)
      if (match(rest, /\)( begin)?$/)) {
        cond = substr(rest, 1, RSTART - 1)
        return substr(t, 1, i) "!(" cond ")" substr(rest, RSTART)
      }
    } else if (s > 1 && (i = index(tail, " ? "))) {
      cond = substr(tail, 1, i - 1)
      if (cond ~ /^[A-Za-z_][A-Za-z0-9_.]*(\[[A-Za-z0-9_]*\])?$/) out = "!" tail
      else if (cond ~ /^\([^()]*\)$/) out = "!" tail
    }
  } else if (op == "const") {
    i = index(tail, "1'b1")
    d = index(tail, "1'b0")
    if (i && (!d || i < d)) out = swap(tail, "1'b1", "1'b0")
    else if (d) out = swap(tail, "1'b0", "1'b1")
  } else if (op == "drop") {
    # Drop one simple term of an OR
    if (match(tail, / \|\|? [!~]?[A-Za-z_][A-Za-z0-9_.]*(\[[A-Za-z0-9_]*\])?(\.[A-Za-z_][A-Za-z0-9_]*)?/)) {
      next_char = substr(tail, RSTART + RLENGTH, 1)
      if (next_char == "" || next_char == ";" || next_char == ")" || next_char == ",")
        out = substr(tail, 1, RSTART - 1) substr(tail, RSTART + RLENGTH)
    }
  } else if (op == "index") {
    # Constant index off by one, down unless it is zero, to stay in range
    if (match(tail, /\[[0-9]\]/)) {
      d = substr(tail, RSTART + 1, 1)
      d = (d == 0) ? 1 : d - 1
      out = substr(tail, 1, RSTART) d substr(tail, RSTART + 2)
    }
  }
  return out == "" ? "" : head out
}

# Control lines: conditions, case labels, handshakes, state, enables and
# counts, and assignments of a condition. Everything else is data.
function kind_of(t,   lhs, s, n, w, i) {
  if (t ~ /^(end else if|else if|if|case|unique case) \(/) return "control"
  s = expr_start(t)
  lhs = substr(t, 1, s - 1)
  n = split(lhs, w, /[^A-Za-z0-9]+/)
  for (i = 1; i <= n; i++) if (w[i] in control_word) return "control"
  if (substr(t, s) ~ /(^| )(&&|\|\||==|!=|<|>|<=|>=)( |$)|^!/) return "control"
  return "data"
}

apply == 1 {
  print mutate($0, op)
  next
}

FNR == 1 {
  header = 0
  checker = 0
  in_type = 0
}

{
  t = $0
  sub(/^[ \t]+/, "", t)
  sub(/[ \t]+$/, "", t)
}

# Checker logic that only simulation compiles
t ~ /^`ifndef HS_NO_ASSERT/ { checker = 1; next }
checker && t ~ /^`endif/ { checker = 0; next }
checker { next }

# Parameter and port lists
t ~ /^module / { header = 1 }
header { if (t ~ /^\);/) header = 0; next }

# Type bodies
t ~ /^typedef .*\{$/ { in_type = 1; next }
in_type { if (t ~ /^\}/) in_type = 0; next }

# Comments, macros, assertions, declarations, loops, generate blocks,
# instances, reset branches and lint tie-offs
t == "" || t ~ /^(\/\/|`)/ { next }
t ~ /(^|[^A-Za-z_])(assert|assume|cover)([^A-Za-z_]|$)|\$(display|error|fatal|finish|info|warning)/ { next }
t ~ /^(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|parameter|typedef|import|function|endfunction|task|endtask|module|endmodule|input|output|inout)( |\[|$)/ { next }
t ~ /^[A-Za-z_][A-Za-z0-9_]*(::[A-Za-z_][A-Za-z0-9_]*)?_t( |\[|$)/ { next }
t ~ /^for \(|^always|begin : g_|^\.|^\)|^hs_[a-z0-9_]+ (#\(|u_)/ { next }
t ~ /rst_ni|^(assign )?unused/ { next }

{
  list = ""
  for (i = 1; i <= nops; i++) {
    if (mutate(t, ops[i]) != "") list = list (list == "" ? "" : ",") ops[i]
  }
  if (list != "") printf "%s\t%s\t%s\t%s\t%d\t%s\t%s\n", unit, test, kind_of(t), file, FNR, list, t
}
