import pyuvm
from meter_helpers import GREEN, YELLOW, MeterTest, Profile, host_rules, meter_fields, settle, with_classes
from skmodel.meter import rate_register

from env.clocking import cycle_now, wait_cycles

CLOCK_HZ = 425e6
# (name, committed bits/s, peak bits/s, committed burst, peak burst, frame lengths, share of keys)
SETTINGS = (
    ("low", 1e9, 2e9, 300, 600, (64, 64), 0.15),
    ("middle", 10e9, 25e9, 3000, 6000, (256, 512), 0.35),
    ("high", 100e9, 200e9, 10_000, 20_000, (1000, 4000), 0.5),
)
KEY_RATE = 0.15
OVERSUBSCRIBED = 2
# every bucket of the three settings is empty well within this
WARMUP = 1500
# a bucket ends the window at most one frame from where it began, which stays
# under 1 % of the low setting's committed bytes
WINDOW = 30_000
TOLERANCE = 0.01


@pyuvm.test()
class MeterRate(MeterTest):
    """Long-run accuracy of the meters. Three rules, each offered at least twice its
    peak rate, are metered at a low, a middle and a high setting (1 and 2 Gb/s, 10
    and 25 Gb/s, 100 and 200 Gb/s committed and peak) with keys in about one
    cycle in eight. Over a 30,000-cycle window that starts once the
    buckets have drained, the green bytes of each rule, counted from the colors in
    the results, must be within 1 % of its committed rate, and the green and yellow
    bytes within 1 % of its peak rate. The figures are printed one line a setting."""

    async def body(self):
        rules = self.parameters["RULES"]
        pairs = host_rules(self.RULE_COUNT, rules, f"{self.seed}/rules", (4,))
        self.streams = [pairs[index][0].rule_id for index in range(len(SETTINGS))]
        pairs = with_classes(pairs, {rule_id: 1 + index for index, rule_id in enumerate(self.streams)})
        profiles = {
            1 + index: Profile(rate_register(peak), rate_register(commit), peak_burst, commit_burst)
            for index, (_, commit, peak, commit_burst, peak_burst, _, _) in enumerate(SETTINGS)
        }
        profiles[4] = Profile(rate_register(1e9), rate_register(1e9), 2000, 2000)
        await self.start_meters(pairs, profiles)
        rng = self.rng
        shares = [setting[6] for setting in SETTINGS]

        def make_keys(count):
            keys = []
            for index in rng.choices(range(len(SETTINGS)), weights=shares, k=count):
                low, high = SETTINGS[index][5]
                keys.append(self.maker.key(self.streams[index], rng.randint(low, high)))
            return keys

        self.env.keys.driver.set_rate(KEY_RATE, self.seed)
        traffic = self.start_traffic(make_keys)
        await wait_cycles(self.dut, WARMUP)
        first = cycle_now()
        await wait_cycles(self.dut, WINDOW)
        last = cycle_now()
        await traffic.stop()
        self.env.keys.driver.set_rate(1.0, self.seed)
        await settle(self, 16)

        seconds = (last - first) / CLOCK_HZ
        failures = []
        for index, (name, commit, peak, _, _, _, _) in enumerate(SETTINGS):
            green, yellow, offered = self.bytes_of(self.streams[index], first, last)
            green_bps = 8 * green / seconds
            passed_bps = 8 * (green + yellow) / seconds
            green_error = green_bps / commit - 1
            passed_error = passed_bps / peak - 1
            print(
                f"meter_rate setting={name} cir_bps={commit:.6g} pir_bps={peak:.6g} "
                f"window_cycles={last - first} offered_bps={8 * offered / seconds:.6g} "
                f"green_bps={green_bps:.6g} green_error_pct={100 * green_error:+.3f} "
                f"green_yellow_bps={passed_bps:.6g} green_yellow_error_pct={100 * passed_error:+.3f}",
                flush=True,
            )
            assert offered > OVERSUBSCRIBED * peak * seconds / 8, f"setting {name} is not over-subscribed"
            if abs(green_error) > TOLERANCE or abs(passed_error) > TOLERANCE:
                failures.append(name)
        assert not failures, f"rates off by more than 1 % at the {', '.join(failures)} settings"
        await self.finish_meters()

    def bytes_of(self, rule_id, first, last):
        """Green, yellow and offered bytes of the keys on a rule accepted in
        [first, last), from the colors of the results the block sent."""
        green = yellow = offered = 0
        for entry in self.log.since(first, last):
            if entry.rule_id != rule_id:
                continue
            metered, color = meter_fields(entry.actual)
            assert metered, f"key on rule {rule_id} accepted in cycle {entry.cycle} not metered"
            length = entry.key.frame_length
            offered += length
            if color == GREEN:
                green += length
            elif color == YELLOW:
                yellow += length
        return green, yellow, offered
