#!/usr/bin/env python3
"""Expected scan-outs of the 16 demonstrator chains for one run, simulated on the pl_demo_logic netlist."""

import argparse
import io
import json
import os
import signal
import socket
import sys
import time
import traceback
from contextlib import redirect_stderr

# Socket of the oracle server that a top-level run starts beside the simulation
SERVER_VARIABLE = "PL_DEMO_ORACLE_SERVER"
SERVER_WAIT = 10.0


def build_parser():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", help="gate-level netlist of pl_demo_logic")
    parser.add_argument("--in", dest="input", help="request file")
    parser.add_argument("--out", help="response file")
    parser.add_argument("--no-hold-latch", action="store_true", help="build without hold latches (latch = flop)")
    parser.add_argument("--prepare", action="store_true",
                        help="only parse the netlist and compile the simulator into the caches")
    parser.add_argument("--serve", metavar="SOCKET",
                        help="answer the requests of one run on this socket until stopped")
    return parser


def socket_address(path):
    # A Unix socket path is limited to 107 bytes, so a long one is given relative to the folder
    return os.path.relpath(path) if len(path) > 100 else path


def forward(argv):
    """Exit status of a request answered by the run's server, or None when there is no server."""
    path = os.environ.get(SERVER_VARIABLE)
    if not path:
        return None
    arguments = build_parser().parse_args(argv)
    if arguments.prepare or arguments.serve:
        return None
    request = {
        "netlist": arguments.netlist and os.path.abspath(arguments.netlist),
        "input": arguments.input and os.path.abspath(arguments.input),
        "out": arguments.out and os.path.abspath(arguments.out),
        "no_hold_latch": arguments.no_hold_latch,
    }

    # The server is started together with the simulation and may still be binding its socket
    deadline = time.monotonic() + SERVER_WAIT
    connection = socket.socket(socket.AF_UNIX, socket.SOCK_STREAM)
    while True:
        try:
            connection.connect(socket_address(path))
            break
        except (FileNotFoundError, ConnectionRefusedError):
            if time.monotonic() > deadline:
                print(f"demo_oracle: no server at {path}, running alone", file=sys.stderr)
                connection.close()
                return None
            time.sleep(0.02)

    with connection:
        connection.sendall(json.dumps(request).encode())
        connection.shutdown(socket.SHUT_WR)
        reply = b"".join(iter(lambda: connection.recv(65536), b""))
    try:
        answer = json.loads(reply)
        status, text = int(answer["status"]), str(answer["stderr"])
    except (ValueError, KeyError, TypeError):
        print(f"demo_oracle: server at {path} gave no answer", file=sys.stderr)
        return 1
    sys.stderr.write(text)
    return status


# A request handed to the server must not import numpy and kyupy, which take over a second
if __name__ == "__main__":
    forwarded = forward(sys.argv[1:])
    if forwarded is not None:
        sys.exit(forwarded)

import pickle  # noqa: E402

import numpy as np  # noqa: E402

CHAINS = 16
CHAIN_LEN = 250
CELLS = CHAINS * CHAIN_LEN
DOMAINS = 4
CHAINS_PER_DOMAIN = CHAINS // DOMAINS
X_CHAINS = (14, 15)
ALL_DOMAINS = (1 << DOMAINS) - 1

ZERO, ONE, X = 0, 1, 2
CHARS = np.array(list("01x"))

EXIT_USAGE = 2
EXIT_X_RULE = 3


class OracleError(Exception):
    pass


class XRuleError(Exception):
    pass


def parse_request(path):
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise OracleError(f"cannot read request: {error}")

    body = [(number, line.split()) for number, line in enumerate(lines, 1) if line.strip()]
    if not body or body[0][1] != ["init", "x"]:
        raise OracleError("request must start with 'init x'")
    if body[-1][1] != ["end"]:
        raise OracleError("request must end with 'end'")

    cycles = []
    for number, fields in body[1:-1]:
        if len(fields) != 5 or fields[0] != "c":
            raise OracleError(f"line {number}: expected 'c <hu> <cap> <sft> <si>', got {' '.join(fields)!r}")
        masks = []
        for text in fields[1:4]:
            if len(text) != 1 or text not in "0123456789abcdefABCDEF":
                raise OracleError(f"line {number}: bad domain mask {text!r}")
            masks.append(int(text, 16))
        hold_update, capture, shift = masks
        if capture & shift:
            raise OracleError(f"line {number}: domain mask {capture & shift:x} both captures and shifts")
        scan_in = fields[4]
        if len(scan_in) != CHAINS or set(scan_in) - set("01"):
            raise OracleError(f"line {number}: scan-in must be {CHAINS} characters 0/1, got {scan_in!r}")
        cycles.append((hold_update, capture, shift, np.array([int(bit) for bit in scan_in], dtype=np.uint8)))
    return cycles


def chains_of(domain_mask):
    return np.array([(domain_mask >> (chain // CHAINS_PER_DOMAIN)) & 1 for chain in range(CHAINS)], dtype=bool)


class Netlist:
    """The next-state function on kyupy's four-valued simulator, two evaluations side by side."""

    def __init__(self, path):
        if not os.path.isfile(path):
            raise OracleError(f"netlist {path} not found (run make demo-netlist)")

        # The numba kernel is compiled once and kept beside the netlist, because compiling takes a minute
        os.environ.setdefault("NUMBA_CACHE_DIR", os.path.join(os.path.dirname(os.path.abspath(path)), "numba_cache"))
        import numba
        from kyupy import logic
        import kyupy.logic_sim as logic_sim

        if hasattr(logic_sim.c_prop_4v_cpu, "py_func"):
            logic_sim.c_prop_4v_cpu = numba.njit(cache=True)(logic_sim.c_prop_4v_cpu.py_func)

        self.logic = logic
        self.sim, self.state_in, self.state_out, self.reset, self.sources = self._cached(
            path, ".sim.pkl", lambda: self._build(self._load(path), logic_sim))
        self.stamp = Netlist._stamp(path)

        self.to_mv = np.array([logic.ZERO, logic.ONE, logic.UNKNOWN], dtype=np.uint8)
        self.from_mv = np.full(256, X, dtype=np.uint8)
        self.from_mv[logic.ZERO] = ZERO
        self.from_mv[logic.ONE] = ONE

    @staticmethod
    def _build(circuit, logic_sim):
        sim = logic_sim.LogicSim4V(circuit, sims=2)
        position = {node.name: index for index, node in enumerate(circuit.s_nodes)}

        def ports(name, width):
            names = [f"{name}[{bit}]" for bit in range(width)] if width > 1 else [name]
            missing = [entry for entry in names if entry not in position]
            if missing:
                raise OracleError(f"netlist has no port {missing[0]}")
            return np.array([position[entry] for entry in names])

        sources = np.concatenate([ports("i_sram_rd_data", 32), ports("i_async_in", 1)])

        # The simulator keeps the circuit only for its set-up. Unpickling the circuit took a
        # third of a request's start-up time, so it is left out of the cache.
        sim.circuit = None
        return sim, ports("i_state", CELLS), ports("o_state_nxt", CELLS), ports("i_rst_n", 1), sources

    @staticmethod
    def _stamp(path):
        stamp = os.stat(path)
        return (os.path.abspath(path), stamp.st_size, stamp.st_mtime_ns)

    @staticmethod
    def _cached(path, suffix, build):
        """The object that build() makes from the netlist, kept in a pickle beside it."""
        key = Netlist._stamp(path)
        cache = path + suffix
        try:
            with open(cache, "rb") as handle:
                cached_key, value = pickle.load(handle)
            if cached_key == key:
                return value
        except (OSError, EOFError, pickle.UnpicklingError, ValueError):
            pass
        value = build()
        temporary = f"{cache}.{os.getpid()}"
        with open(temporary, "wb") as handle:
            pickle.dump((key, value), handle)
        os.replace(temporary, cache)
        return value

    @staticmethod
    def _load(path):
        # Parsing needs kyupy's cell library, whose import alone takes several seconds
        def parse():
            from kyupy import verilog

            return verilog.load(path)

        return Netlist._cached(path, ".kyupy.pkl", parse)

    def evaluate(self, state, reference):
        """Next state of every cell. Slot 0 sees the X sources as X, slot 1 ties them to 0."""
        assign = self.sim.s_assign
        assign[:, :] = self.logic.ZERO
        assign[self.state_in, 0] = self.to_mv[state]
        assign[self.state_in, 1] = self.to_mv[reference]
        assign[self.reset, :] = self.logic.ONE
        assign[self.sources, 0] = self.logic.UNKNOWN
        self.sim.s_to_c()
        self.sim.c_prop()
        self.sim.c_to_s()
        result = self.sim.s_result[self.state_out]
        return self.from_mv[result[:, 0]], self.from_mv[result[:, 1]]


class Partition:
    """Flops and hold latches of the 16 chains, in the true state and in a reference without X sources."""

    def __init__(self, netlist, hold_latch):
        self.netlist = netlist
        self.hold_latch = hold_latch
        self.flop = np.full((CHAINS, CHAIN_LEN), X, dtype=np.uint8)
        self.latch = self.flop.copy()
        self.flop_ref = self.flop.copy()
        self.latch_ref = self.flop.copy()
        self.x_side = chains_of(0)
        self.x_side[list(X_CHAINS)] = True
        self.in_event = False
        self.captures = 0
        self.unknown_outputs = 0

    def _open_latches(self, chains):
        if not self.hold_latch:
            chains = np.ones(CHAINS, dtype=bool)
        self.latch[chains] = self.flop[chains]
        self.latch_ref[chains] = self.flop_ref[chains]

    def step(self, number, hold_update, capture, shift, scan_in):
        hold_chains = chains_of(hold_update)
        self._open_latches(hold_chains)

        scan_out = None
        if shift:
            scan_out = self.flop[:, CHAIN_LEN - 1].copy()
            self.unknown_outputs += int(np.count_nonzero(scan_out == X))
        if shift == ALL_DOMAINS:
            self.in_event = False

        flop = self.flop.copy()
        flop_ref = self.flop_ref.copy()

        if capture:
            # X carried in from earlier events is not this event's doing, so the reference starts from the true state
            if not self.in_event:
                self.in_event = True
                self.latch_ref = self.latch.copy()
                self.flop_ref = self.flop.copy()
            nxt, nxt_ref = self.netlist.evaluate(self.latch.reshape(-1), self.latch_ref.reshape(-1))
            nxt = nxt.reshape(CHAINS, CHAIN_LEN)
            nxt_ref = nxt_ref.reshape(CHAINS, CHAIN_LEN)
            capture_chains = chains_of(capture)
            flop[capture_chains] = nxt[capture_chains]
            flop_ref[capture_chains] = nxt_ref[capture_chains]
            self.captures += 1

            escaped = capture_chains[:, None] & ~self.x_side[:, None] & (nxt == X) & (nxt_ref != X)
            if escaped.any():
                cells = [f"chain {chain} cell {cell}" for chain, cell in zip(*np.nonzero(escaped))]
                more = f" and {len(cells) - 8} more" if len(cells) > 8 else ""
                raise XRuleError(f"request line {number}: X from the X sources captured outside chains "
                                 f"{X_CHAINS[0]} and {X_CHAINS[1]}: {', '.join(cells[:8])}{more}")

        if shift:
            shift_chains = chains_of(shift)
            flop[shift_chains, 1:] = self.flop[shift_chains, :-1]
            flop[shift_chains, 0] = scan_in[shift_chains]
            flop_ref[shift_chains, 1:] = self.flop_ref[shift_chains, :-1]
            flop_ref[shift_chains, 0] = scan_in[shift_chains]

        self.flop = flop
        self.flop_ref = flop_ref
        self._open_latches(hold_chains)
        return scan_out


def run(arguments, netlist):
    cycles = parse_request(arguments.input)
    partition = Partition(netlist, not arguments.no_hold_latch)
    lines = []
    # Request line numbers count from the 'init x' line
    for number, (hold_update, capture, shift, scan_in) in enumerate(cycles, 2):
        scan_out = partition.step(number, hold_update, capture, shift, scan_in)
        if scan_out is not None:
            lines.append("".join(CHARS[scan_out]))
    lines.append("done")

    temporary = f"{arguments.out}.{os.getpid()}"
    with open(temporary, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(temporary, arguments.out)
    print(f"demo_oracle: {len(cycles)} cycles, {partition.captures} capture evaluations, "
          f"{len(lines) - 1} unload slices, {partition.unknown_outputs} unknown scan-out bits", file=sys.stderr)


def answer(arguments, netlists):
    """Exit status of one request. A server keeps its netlist in netlists from one request to the next."""
    try:
        if not arguments.netlist:
            raise OracleError("--netlist is required")
        if not arguments.input or not arguments.out:
            raise OracleError("--in and --out are required")
        if os.path.exists(arguments.out):
            os.remove(arguments.out)
        netlist = netlists.get(arguments.netlist)
        stale = netlist is None or not os.path.isfile(arguments.netlist)
        if stale or netlist.stamp != Netlist._stamp(arguments.netlist):
            netlist = netlists[arguments.netlist] = Netlist(arguments.netlist)
        run(arguments, netlist)
    except OracleError as error:
        print(f"demo_oracle: error: {error}", file=sys.stderr)
        return EXIT_USAGE
    except XRuleError as error:
        print(f"demo_oracle: X rule violation: {error}", file=sys.stderr)
        return EXIT_X_RULE
    return 0


def serve(path):
    """Answers requests until SIGTERM or until the shell that started the server is gone."""
    parent = os.getppid()
    netlists = {}
    if os.path.exists(path):
        os.remove(path)
    listener = socket.socket(socket.AF_UNIX, socket.SOCK_STREAM)
    listener.bind(socket_address(path))
    listener.listen(1)
    listener.settimeout(1.0)
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(0))

    try:
        while os.getppid() == parent:
            try:
                connection, _ = listener.accept()
            except socket.timeout:
                continue
            with connection:
                connection.settimeout(None)
                request = json.loads(b"".join(iter(lambda: connection.recv(65536), b"")))
                arguments = argparse.Namespace(**request)
                text = io.StringIO()
                with redirect_stderr(text):
                    try:
                        status = answer(arguments, netlists)
                    except Exception:
                        traceback.print_exc()
                        status = 1
                connection.sendall(json.dumps({"status": status, "stderr": text.getvalue()}).encode())
    finally:
        listener.close()
        if os.path.exists(path):
            os.remove(path)
    return 0


def main():
    arguments = build_parser().parse_args()

    if arguments.serve:
        return serve(os.path.abspath(arguments.serve))
    if arguments.prepare:
        if not arguments.netlist:
            print("demo_oracle: error: --netlist is required", file=sys.stderr)
            return EXIT_USAGE
        try:
            netlist = Netlist(arguments.netlist)
        except OracleError as error:
            print(f"demo_oracle: error: {error}", file=sys.stderr)
            return EXIT_USAGE
        netlist.evaluate(np.full(CELLS, X, dtype=np.uint8), np.full(CELLS, X, dtype=np.uint8))
        return 0
    return answer(arguments, {})


if __name__ == "__main__":
    sys.exit(main())
