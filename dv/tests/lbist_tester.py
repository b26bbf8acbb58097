# =============================================================================
# lbist_tester.py
# Tester pin driver for the tester modes
# =============================================================================
import math

from cocotb.triggers import Timer

# -----------------------------------------------------------------------------
# Protocol timing
# -----------------------------------------------------------------------------
# Pins change 1 ns after a falling edge of test_clk_i and are strobed 1 ns
# before the next rising edge, which keeps the setup and hold margins at 100 MHz.
SHIFT_PERIOD_PS = 10_000
HOLD_PS         = 1_000
STROBE_PS       = 1_000
CAPTURE_MARGIN  = 10

PINS = {
    "clock":  "test_clk_i",
    "enable": "tester_se_i",
    "update": "tester_update_i",
    "inputs": "tester_si_i",
    "output": "tester_so_o",
}


def strobe_value(value):
    """Strobed channels as an integer, or as a string where a bit is X or Z."""
    return value.to_unsigned() if value.is_resolvable else str(value)


class TesterDriver:
    """The tester's side of the tester modes.

    The driver keeps ``test_clk_i`` low between its own calls, so that a mode
    change or a capture window can follow any call. Setting ``stop`` ends a
    running :meth:`shift` after its current cycle.
    """

    def __init__(self, dut, core_period_ps, period_ps=SHIFT_PERIOD_PS, pins=None):
        names = dict(PINS, **(pins or {}))
        self.clock = getattr(dut, names["clock"])
        self.enable = getattr(dut, names["enable"])
        self.update = getattr(dut, names["update"])
        self.inputs = getattr(dut, names["inputs"])
        self.output = getattr(dut, names["output"])
        # The tester raises no clock edge while the core reset pin is low
        self.core_reset = getattr(dut, "rst_ni", None)
        self.core_period_ps = core_period_ps
        self.period_ps = period_ps
        self.high_ps = period_ps // 2
        self.stop = False

    # -------------------------------------------------------------------------
    # Pin states
    # -------------------------------------------------------------------------
    def park(self):
        """All tester pins low, the clock included."""
        self.clock.value = 0
        self.enable.value = 0
        self.update.value = 0
        self.inputs.value = 0

    async def idle(self, duration_ps):
        """Clock and scan enable low for ``duration_ps``."""
        self.enable.value = 0
        self.update.value = 0
        await Timer(duration_ps, unit="ps")

    # -------------------------------------------------------------------------
    # Shift cycles
    # -------------------------------------------------------------------------
    async def cycle(self, channels, enable=1, update=0):
        """One period of ``test_clk_i``, starting 1 ns after a falling edge.

        Returns the channels strobed before the rising edge.
        """
        self.enable.value = enable
        self.update.value = update
        self.inputs.value = channels
        await Timer(self.period_ps - self.high_ps - HOLD_PS - STROBE_PS, unit="ps")

        strobed = strobe_value(self.output.value)
        await Timer(STROBE_PS, unit="ps")

        await self.wait_core_reset()
        self.clock.value = 1
        await Timer(self.high_ps, unit="ps")
        self.clock.value = 0
        await Timer(HOLD_PS, unit="ps")
        return strobed

    async def wait_core_reset(self):
        """Section 7: in a tester mode ``test_clk_i`` has no rising edge while ``rst_ni`` is low.

        The rise waits for the pin to rise and then one more core cycle.
        """
        if self.core_reset is None or str(self.core_reset.value) == "1":
            return
        while str(self.core_reset.value) != "1":
            await self.core_reset.value_change
        await Timer(self.core_period_ps, unit="ps")

    async def shift(self, words, update_first=False):
        """One shift edge for each channel word, strobes returned in order.

        Scan enable stays high afterwards, because its fall starts a capture
        burst in the tester modes.
        """
        strobed = []
        for index, channels in enumerate(words):
            if self.stop:
                break
            update = 1 if (update_first and index == 0) else 0
            strobed.append(await self.cycle(channels, enable=1, update=update))
        self.update.value = 0
        return strobed

    async def pattern(self, channel_data):
        """A compressed pattern: the first edge carries the update."""
        return await self.shift(channel_data, update_first=True)

    # -------------------------------------------------------------------------
    # Capture window
    # -------------------------------------------------------------------------
    def capture_window_ps(self, settle, capture):
        """The protocol's shortest window, ``G + K + 10`` core cycles."""
        return (settle + capture + CAPTURE_MARGIN) * self.core_period_ps

    async def capture(self, settle, capture, extra_ps=0):
        """Scan enable and clock low for the capture burst.

        The window is counted from the fall of ``tester_se_i``, 1 ns after
        the falling edge that ended the previous call.
        """
        await self.idle(math.ceil(self.capture_window_ps(settle, capture)) + extra_ps)
