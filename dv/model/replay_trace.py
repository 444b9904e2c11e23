#!/usr/bin/env python3
"""Turn a trace of tb_txpipe_trace into a copy of the transmit pipeline model that must follow it."""
import argparse
import re
import sys


def switch(name, kind, values, default):
    lines = [f"function {name}(step: Step): {kind};", "begin", "  switch step"]
    for step, value in enumerate(values):
        if value != default:
            lines.append(f"  case {step}: return {value};")
    lines += [f"  else return {default};", "  endswitch;", "end;", ""]
    return "\n".join(lines)


def insert(text, anchor, addition, after=True):
    if text.count(anchor) != 1:
        sys.exit(f"replay_trace.py: anchor not found once in the model: {anchor!r}")
    return text.replace(anchor, anchor + addition if after else addition + anchor)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model")
    parser.add_argument("trace")
    parser.add_argument("output")
    parser.add_argument("--lanes", type=int, choices=(8, 16), required=True)
    parser.add_argument("--ready-odd", type=int, choices=(0, 1), default=1)
    parser.add_argument("--cut-through", type=int, choices=(0, 1), default=0)
    args = parser.parse_args()

    names = ("cycle", "feedback", "arrive", "interval", "lose", "take", "read", "hold", "cut",
             "settle")
    rows = [list(map(int, line.split())) for line in open(args.trace) if line.strip()]
    if not rows or [row[0] for row in rows] != list(range(len(rows))):
        sys.exit("replay_trace.py: trace is empty or has gaps")
    if any(len(row) != len(names) for row in rows):
        sys.exit(f"replay_trace.py: a trace line does not have {len(names)} fields")
    steps = len(rows)
    column = {name: [row[index] for row in rows] for index, name in enumerate(names)}
    boolean = {0: "false", 1: "true"}

    model = open(args.model).read()
    start = model.index('startstate "16 lanes"')
    end = model.index("ruleset ")
    functions = "\n".join([
        switch("feedback_at", "Feedback", column["feedback"], 0),
        switch("arrive_at", "boolean", [boolean[v] for v in column["arrive"]], "false"),
        switch("interval_at", "boolean", [boolean[v] for v in column["interval"]], "false"),
        switch("lose_at", "boolean", [boolean[v] for v in column["lose"]], "false"),
        switch("take_at", "0..6", column["take"], 0),
        switch("read_at", "0..2", column["read"], 0),
        switch("hold_at", "boolean", [boolean[v] for v in column["hold"]], "false"),
        switch("cut_at", "CutInput", column["cut"], 0),
        switch("settle_at", "0..2", column["settle"], 0),
    ])
    model = (model[:start] + functions +
             f'startstate "trace"\nbegin\n  reset({boolean[args.lanes == 16]}, '
             f'{boolean[args.ready_odd]});\n  step := 0;\nend;\n\n' + model[end:])

    # one path cannot reach every worst case or every end of a cut-through flit
    model, covers = re.subn(r'\n *cover "worst case[^;]*;', "", model)
    if covers != 3:
        sys.exit("replay_trace.py: worst-case covers of the model not found")
    model, covers = re.subn(r'\n *cover "[^"]*"\s*CUT_THROUGH = 0 \|[^;]*;', "", model)
    if covers == 0:
        sys.exit("replay_trace.py: cut-through covers of the model not found")
    model, constants = re.subn(r"\n  CUT_THROUGH: [0-9]+;", f"\n  CUT_THROUGH: {args.cut_through};",
                              model)
    if constants != 1:
        sys.exit("replay_trace.py: CUT_THROUGH not found once in the model")
    model = insert(model, "\ntype\n", f"  Step: 0..{steps};\n")
    model = insert(model, "\nvar\n", "  step: Step;\n")
    model = insert(model, '  rule "clock"\n',
                   "    step < %d & feedback = feedback_at(step) & arrive = arrive_at(step)\n"
                   "    & interval = interval_at(step) & lose = lose_at(step)\n"
                   "    & hold = (hold_at(step) & hold_matters(arrive)) & cut_input = cut_at(step) &\n"
                   % steps)
    model = insert(model, "    -- wire\n", """\
    if !ready then
      assert take_at(step) = 0 "mrt_ftx took a beat the model did not";
    elsif skip_sent then
      assert take_at(step) = 1 "skip set taken in the model only";
    elsif out_index != 0 then
      assert take_at(step) = 5 "later beat taken in the model only";
    elsif out_source = SOURCE_NOP then
      assert take_at(step) = 2 "NOP taken in the model only";
    elsif out_source = SOURCE_NEW then
      assert take_at(step) = 3 "new flit taken in the model only";
    elsif out_source = SOURCE_REPLAY then
      assert take_at(step) = 4 "replay taken in the model only";
    else
      assert take_at(step) = 6 "cut-through flit taken in the model only";
    endif;
""", after=False)
    model = insert(model, "    -- replay ring\n    if feedback", """\
    if replay_go then
      assert read_at(step) = 2 "replay read in the model only";
    elsif take then
      assert read_at(step) = 1 "new read in the model only";
    else
      assert read_at(step) = 0 "read in the RTL only";
    endif;
""", after=False)
    model = insert(model, "    cut_receiver_loses := cut_lost;\n", """\
    if !cut_settle then
      assert settle_at(step) = 0 "cut-through flit settled in the RTL only";
    elsif cut_good then
      assert settle_at(step) = 1 "cut-through flit good in the model only";
    else
      assert settle_at(step) = 2 "cut-through flit nullified in the model only";
    endif;
""")
    model = insert(model, "    rebase(head_next = 1);\n", "    step := step + 1;\n")
    model += f'\ncover "whole trace followed"\n  step = {steps};\n'
    open(args.output, "w").write(model)


if __name__ == "__main__":
    main()
