import re
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]

# Verilator takes these from the first iteration when they sit in a generate loop
DELAYED = re.compile(r"\$(?:past|stable|rose|fell|changed)\b|\|=>|##|`GPF_ASSERT_STREAM\b")
TOKEN = re.compile(r"\bfor\b|\bgenvar\b|\bbegin\b|\bend(?:module|interface|program)?\b|[();]")
IDENTIFIER = re.compile(r"\s*([A-Za-z_]\w*)")


def strip_comments(text):
    """Blank out comments and strings, keeping line numbers."""
    def blank(match):
        return re.sub(r"[^\n]", " ", match.group(0))

    return re.sub(r"//[^\n]*|/\*.*?\*/|\"(?:\\.|[^\"\\])*\"", blank, text, flags=re.S)


def loop_spans(text):
    """Character spans of the bodies of generate for loops."""
    tokens = [(match.start(), match.group(0)) for match in TOKEN.finditer(text)]
    spans, stack, genvars = [], [], set()
    index = 0
    while index < len(tokens):
        start, token = tokens[index]
        # A loop variable is a genvar declared in the header or earlier in the module
        variable = None
        if token == "for" and index + 1 < len(tokens) and tokens[index + 1][1] == "(":
            variable = IDENTIFIER.match(text, tokens[index + 1][0] + 1)
        if variable and variable.group(1) in genvars | {"genvar"}:
            depth, index = 0, index + 1
            while True:
                depth += {"(": 1, ")": -1}.get(tokens[index][1], 0)
                if depth == 0:
                    break
                index += 1
            body = index + 1
            if body < len(tokens) and tokens[body][1] == "begin":
                stack.append(tokens[body][0])
                index = body + 1
                continue
            # One item without begin, up to its semicolon
            end = next((position for position, item in tokens[body:] if item == ";"), len(text))
            spans.append((tokens[index][0], end))
            index = body
            continue
        if token == "genvar":
            declaration = text[start + len(token):text.find(";", start)]
            genvars.update(re.findall(r"[A-Za-z_]\w*", declaration))
        elif token.startswith("end") and token != "end":
            genvars.clear()
        if token == "begin":
            stack.append(None)
        elif token == "end" and stack:
            opened = stack.pop()
            if opened is not None:
                spans.append((opened, start))
        index += 1
    return spans


def delayed_in_loops(text):
    """(line, construct) of every delayed sampled value inside a generate loop."""
    text = strip_comments(text)
    spans = loop_spans(text)
    return [(text.count("\n", 0, match.start()) + 1, match.group(0))
            for match in DELAYED.finditer(text)
            if any(start <= match.start() < end for start, end in spans)]


def test_scanner_finds_loops():
    text = """
module probe (input logic clk_i);
  logic [1:0] a_q;
  for (genvar i = 0; i < 2; i++) begin : g_lane
    logic b;  // $past in a comment
    assign b = a_q[i];
    if (i == 0) begin : g_first
      `GPF_ASSERT(Inner, $past(b) || b)
    end
    `GPF_ASSERT(Step, b |=> a_q[i])
  end
  for (genvar i = 0; i < 2; i++) `GPF_ASSERT(Single, $stable(a_q[i]))
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      a_q[k] <= 1'b0;
    end
  end
  `GPF_ASSERT(Outside, $past(a_q) || g_lane[1].b)
  genvar g, h;
  for (g = 0; g < 2; g++) begin : g_declared
    `GPF_ASSERT(Declared, $rose(a_q[g]))
  end
endmodule

module other (input logic clk_i);
  logic [1:0] a_q;
  always_ff @(posedge clk_i) begin
    for (g = 0; g < 2; g++) begin
      a_q[g] <= $past(a_q[g]);
    end
  end
endmodule
"""
    assert delayed_in_loops(text) == [(8, "$past"), (10, "|=>"), (12, "$stable"), (21, "$rose")]


def test_no_delayed_sample_in_generate_loop():
    files = sorted((REPO / "rtl").glob("*.sv")) + sorted((REPO / "dv").rglob("*.sv"))
    assert len(files) > 20, "RTL and testbench sources not found"
    found = [f"{path.relative_to(REPO)}:{line}: {construct}"
             for path in files for line, construct in delayed_in_loops(path.read_text())]
    assert not found, ("delayed sampled values inside generate loops, which Verilator takes from the "
                       "first iteration (compare with a registered copy instead):\n" + "\n".join(found))
