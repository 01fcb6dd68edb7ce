# =============================================================================
# mutate.awk : fault operators for one RTL line
# =============================================================================
# With op unset, prints the names of the operators that apply to the line.
# With op set, prints the line with that fault planted at its first match.

BEGIN {
  add("eq_to_ne",    " == ",       " != ")
  add("ne_to_eq",    " != ",       " == ")
  add("lt_to_le",    " < ",        " <= ")
  add("gt_to_ge",    " > ",        " >= ")
  add("ge_to_gt",    " >= ",       " > ")
  add("and_to_or",   " && ",       " || ")
  add("or_to_and",   " \\|\\| ",   " && ")
  add("add_to_sub",  " \\+ ",      " - ")
  add("sub_to_add",  " - ",        " + ")
  add("band_to_bor", " & ",        " | ")
  add("bor_to_band", " \\| ",      " & ")
  add("xor_to_or",   " \\^ ",      " | ")
  add("drop_not",    "!",          "")
  add("zero_to_one", "1'b0",       "1'b1")
  add("one_to_zero", "1'b1",       "1'b0")
  add("lane_0_to_1", "\\[0\\]",    "[1]")
  add("lane_1_to_0", "\\[1\\]",    "[0]")
  operators[++count] = "invert_if"
}

function add(name, regex, with) {
  operators[++count] = name
  pattern[name] = regex
  replacement[name] = with
}

# Position of the first match in the code part, or 0
function find(text, regex,    code, cut) {
  cut = index(text, "//")
  code = cut ? substr(text, 1, cut - 1) : text
  # A lone ! only, never part of !=
  if (regex == "!") {
    if (match(code, /![^=]/)) { RLENGTH = 1; return RSTART }
    return 0
  }
  return match(code, regex) ? RSTART : 0
}

# Wraps the condition of the first if in a negation
function invert_if(text,    start, depth, i, c) {
  start = find(text, "(^|[^a-z_])if \\(")
  if (!start) return ""
  start = index(substr(text, start), "(") + start - 1
  depth = 0
  for (i = start; i <= length(text); i++) {
    c = substr(text, i, 1)
    if (c == "(") depth++
    if (c == ")" && --depth == 0)
      return substr(text, 1, start) "!(" substr(text, start + 1, i - start - 1) "))" substr(text, i + 1)
  }
  return ""
}

function apply(text, name,    position) {
  if (name == "invert_if") return invert_if(text)
  position = find(text, pattern[name])
  if (!position) return ""
  return substr(text, 1, position - 1) replacement[name] substr(text, position + RLENGTH)
}

{
  if (op == "") {
    list = ""
    for (i = 1; i <= count; i++)
      if (apply($0, operators[i]) != "") list = list (list == "" ? "" : " ") operators[i]
    print list
  } else {
    print apply($0, op)
  }
}
